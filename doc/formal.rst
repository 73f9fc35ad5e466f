Formal checks
=============

Four units are proved with SymbiYosys at small sizes: the receive buffer, the credit counter with its resync, the command router and the response merge. Each proof is a harness in ``dv/formal/`` that instantiates the unit, constrains its inputs as its neighbours drive them and checks it against a small model written from the interface specification. The harnesses use immediate assertions only, because the formal flow takes no sequence operators. ``make formal`` runs every ``.sby`` file in ``dv/formal/`` in ``build/formal/`` and fails on a failed assertion, an unreached cover point, an undecided proof or a missing tool.

Each ``prove`` task is a full proof with the PDR engine of ABC unless the results table says otherwise. Each ``cover`` task is a bounded search with Yices that reaches every cover point of the harness, so no property holds only because its assumptions leave nothing to check. Run times are the wall-clock times of one run of ``make formal``, which took 75 s in all.

The same properties are written again as concurrent assertions in checker modules (``fv_*_sva.sv``) that are bound into the unit testbenches. The checkers keep the models of the harnesses and take their free choices from a fixed pseudo-random sequence.

.. list-table::
   :header-rows: 1

   * - checker
     - bound into
     - file list
   * - ``fv_rx_fifo_sva``
     - every ``sbr_rx_fifo`` of ``tb_rx_fifo``
     - ``dv/formal/tb_rx_fifo_sva.f``
   * - ``fv_credit_sva``
     - every ``sbr_credit`` of ``tb_credit``
     - ``dv/formal/tb_credit_sva.f``
   * - ``fv_router_sva``, ``fv_resp_arb_sva``
     - ``sbr_router`` and ``sbr_resp_arb`` of ``tb_router``
     - ``dv/formal/tb_router_sva.f``

Receive buffer
--------------

``fv_rx_fifo`` holds ``sbr_rx_fifo`` at its default depth of 4 with 34-bit flits. The inputs are free except that nothing is pushed while the buffer is full and nothing arrives during reset. An abort may come at any time, also with a push or with the pending end already set, so the properties hold for more than the receive path produces. One pushed entry is picked at random and followed through the buffer with the number of real entries ahead of it. An abort in a cycle without a push turns the entry into ``{0, END_BAD}`` only while it is the newest unread entry. An abort with a push turns the pushed flit into the bad end (the receive path never does this, the unit testbench does).

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - ``a_tagged_order``
     - the picked entry reaches the head after exactly the entries pushed before it and leaves with its own value, or as the bad end if it was retagged, so nothing is lost, duplicated or reordered
   * - ``a_tagged_held``
     - the picked entry stays stored until it is read
   * - ``a_count_model``, ``a_count_bound``, ``a_full``
     - the occupancy equals pushes minus real reads and never exceeds the depth, so an abort never uses a slot
   * - ``a_valid``, ``a_pending_first``
     - an abort that finds no unread entry after this cycle sets the pending end, which is read before every stored entry as ``{0, END_BAD}``
   * - ``a_freed_once``
     - ``o_slot_freed`` is high exactly in the cycles a real entry is read, and never for the pending end
   * - ``a_earlier_kept``
     - with the framing of the receive path (an abort only inside a packet whose header has entered), an abort never reaches an entry of an earlier packet

Credit counter and resync
-------------------------

``fv_credit`` holds two ``sbr_credit`` instances for one direction of a hop: the sender half of one and the receiver half of the other, so the owed tokens and the RACK reply are the real logic. The receive buffer is a counter read at free times, and a complete flit may also be discarded with a token returned. Each wire is an in-order queue of six items that moves its head at free times and may lose it. The sender starts a flit only when ``o_credit_ok`` is high, starts a marker only when ``o_marker_req`` is high, and does one of flit, marker or packet end per cycle, as the send path does. Framing errors at either end, RREQ, the 16th packet and loss of receive lock at the sender happen at free times. The timers count their full 1,024 cycles, so the bounded proof below does not reach the starvation and retry timeouts. Loss of receive lock gives up a marker at once and covers the stale RACK instead.

Because the resync id has one bit, a marker can be told only from the one before it. The harness therefore starts no marker while a marker or RACK with the same id is still in flight, which the line guarantees because a RACK returns, or is lost, within the 1,024-cycle retry timeout and the 256-cycle loss of lock.

C + I + O + U + T counts the sender's credits, the flits on the wire, the occupied slots, the tokens owed by the receiver and the tokens on the wire. A resync is clean when its marker was sent and its RACK matched with no loss in between (a lost item on either wire, or loss of receive lock at the sender). The link is settled when no marker or RACK is outstanding, pending or in flight.

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - ``a_credits_bound``
     - the credit counter never exceeds 4
   * - ``a_no_overflow``, ``a_total_bound``
     - C + I + O + U + T never exceeds 4, with or without loss, so a flit started on credit never finds the buffer full
   * - ``a_stale_rack_ignored``
     - a RACK whose id is not that of the outstanding marker, or that comes with no marker outstanding, changes the count only by the flit started in that cycle
   * - ``a_rack_sets_count``
     - a RACK with the current id sets C to max(free - n, 0), where n counts the flits started after the marker, the RACK's own cycle included
   * - ``a_total_after_resync``
     - after a clean resync, C + I + O + U + T equals 4 whenever the link is settled
   * - ``a_owed_model``
     - the owed tokens follow the specification: one per freed slot and per discarded flit, one less per TOKEN sent, cleared by a marker except for a slot read in the marker's cycle

The simulation checker bound into ``sbr_credit`` holds the properties of one instance (``a_credits_bound``, ``a_stale_rack_ignored``, ``a_rack_sets_count`` and a flit started only with ``o_credit_ok``). The sum needs both ends of a hop and is checked by the proof alone.

Router and response merge
-------------------------

``fv_router`` and ``fv_resp_arb`` drive each unit from sources that hold a flit until it is taken and send whole packets. The receive buffer sources (the router input and the forwarded responses) may also replace a waiting flit by ``{0, END_BAD}`` and may offer a lone ``{0, END_BAD}`` between packets. Both units pass a flit from input to output in the cycle it is taken, so one output per flit taken, with its value, also proves the order. Flit data is 32 bits wide and unconstrained.

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - ``a_one_output``, ``a_output_taken``, ``a_taken_output`` (router)
     - every flit taken from the receive buffer leaves by exactly one output in the same cycle, except a lone ``END_BAD`` between packets, which is dropped
   * - ``a_dn_data``, ``a_cmd_data`` (router)
     - a forwarded header leaves with the hop count decremented and every other field kept, and every other flit leaves unchanged
   * - ``a_packet_output``, ``a_head_outside_packet`` (router)
     - every flit of a packet takes the output of its header, with the same no-route flag
   * - ``a_dn_hop``, ``a_local_hop``, ``a_no_route_hop`` (router)
     - a header with hop count zero is kept, and any other is forwarded or kept as no-route
   * - ``a_one_source``, ``a_output_data``, ``a_local_delivered``, ``a_fwd_delivered`` (merge)
     - every output flit comes from exactly one source unchanged, and every flit taken from a source leaves in the same cycle, except a lone ``END_BAD`` of the forwarded stream
   * - ``a_no_interleave``, ``a_packet_starts`` (merge)
     - after a header, only flits of the same source leave until its end
   * - ``a_local_wait``, ``a_fwd_wait`` (merge)
     - while a source offers a header, the other source starts at most one packet

Results
-------

.. list-table::
   :header-rows: 1

   * - job
     - size
     - proof
     - result
     - time
   * - ``fv_rx_fifo``
     - depth 4
     - PDR, full
     - proved, covers reached in 2 to 5 steps
     - 15 s
   * - ``fv_credit``
     - depth 4, wires of 6 items
     - bounded, 16 steps from reset (Bitwuzla)
     - no failure, covers reached in 5 to 11 steps
     - 50 s
   * - ``fv_router``
     - 34-bit flits
     - PDR, full
     - proved, covers reached in 2 to 3 steps
     - under 1 s
   * - ``fv_resp_arb``
     - 34-bit flits
     - PDR, full
     - proved, covers reached in 1 to 5 steps
     - under 1 s

The credit proof is bounded because PDR did not converge on it: runs with wires of six and of four items were stopped after 12 to 15 minutes without a result, and k-induction fails up to 24 steps on states that cannot be reached. Sixteen steps cover a marker, its RACK and a full buffer with tokens crossing the marker, and a stale RACK after a loss of lock. Each harness was also run against a unit with one line changed (the retag slot of the buffer, the freed-slot pulse, the route release of the router, the round robin of the merge and the id check of the RACK), and each change was caught.
