Formal checks
=============

Sixteen jobs are proved with SymbiYosys at small sizes: the receive buffer, the credit counter with its resync, the command router, the response merge, the staging store, the commit engine, the repair chain engine, the sequencer, the three proofs of the CRC rule (the link receiver, the link transmitter, and the command engine with the staging store, commit engine and register file), and five jobs on the logic BIST companion. Each proof is a harness in ``dv/formal/`` that instantiates the unit, constrains its inputs as its neighbours drive them and checks it against a small model written from the interface specification. The harnesses use immediate assertions only, because the formal flow takes no sequence operators. The formal front end defines ``SYNTHESIS``, so the units' own concurrent assertions are not read. A harness picks a free value that must stay constant (a tracked word, for example) as an input that is assumed equal to its value in the cycle before, because the front end ignores the ``anyconst`` attribute. ``make formal`` runs every ``.sby`` file in ``dv/formal/`` in ``build/formal/`` and fails on a failed assertion, an unreached cover point, an undecided proof or a missing tool.

Each ``prove`` task is a full proof with the PDR engine of ABC unless the results table says otherwise. Each ``cover`` task is a bounded search with Yices that reaches every cover point of the harness, so no property holds only because its assumptions leave nothing to check. Run times are the wall-clock times of one run of ``make formal``, which took 75 s in all for the first four jobs. The later jobs were timed in runs on a machine shared with simulation builds, so their times are upper bounds. The jobs are independent, and ``make -j formal`` runs them side by side.

The properties are written again as concurrent assertions in checker modules (``fv_*_sva.sv``) that are bound into the unit testbenches. The checkers keep the models of the harnesses and take their free choices from a fixed pseudo-random sequence. They leave out ``a_no_grant_in_reset``, ``a_one_strobe``, ``a_write_complete``, ``a_busy_until_done``, both ``a_quiet_reset`` and ``a_off_no_update``, and the credit checker holds only the properties of one instance, as described below. A simulator can read ``disable iff`` as already released at the last edge of a reset that a nonblocking assignment releases at that edge, so every checker property that spans edges has ``i_rst_n`` at the head of its antecedent, as the units' own assertions have, and the receive buffer's and staging store's checks of outputs that the reset holds low accept a low ``i_rst_n``. The harnesses need no such term, because their registered copies are taken only out of reset or cleared by it.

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
   * - ``fv_stage_sva``, ``fv_iae_shift_sva``
     - ``sbr_stage`` and ``sbr_iae_shift`` of ``tb_shift``
     - ``dv/formal/tb_shift_sva.f``
   * - ``fv_repair_sva``, ``fv_seq_sva``
     - ``sbr_repair`` and ``sbr_seq`` of ``tb_memctl``
     - ``dv/formal/tb_memctl_sva.f``
   * - ``fv_iae_cmd_sva``, ``fv_regs_sva``
     - ``sbr_iae_cmd`` and ``sbr_regs`` of ``tb_engine``
     - ``dv/formal/tb_engine_sva.f``
   * - ``fv_link_rx_sva``
     - ``sbr_link_rx`` of ``tb_sbr_link_rx``
     - ``dv/formal/tb_link_rx_sva.f``
   * - ``fv_link_rx_sva``, ``fv_link_tx_sva``
     - ``sbr_link_rx`` and ``sbr_link_tx`` of both ports of ``tb_link_port_smoke`` and ``tb_sbr_link_port``
     - ``dv/formal/tb_link_port_smoke_sva.f``, ``dv/formal/tb_link_port_sva.f``
   * - ``fv_lbist_sva``
     - ``sbr_lbist`` of ``tb_lbist_32`` and ``tb_lbist_40``
     - ``dv/formal/tb_lbist_sva.f``

Receive buffer
--------------

``fv_rx_fifo`` holds ``sbr_rx_fifo`` at its default depth of 4. A flit is built in its slot by bit writes of free bits in wire order, starting again at bit 0 when a flit is cut short, and is then pushed with a free kind. A header or payload push follows all 32 bit writes, an end entry takes its data from its kind, and no bit is written in the cycle of a push. Nothing is written or pushed while the buffer is full, and nothing arrives during reset. An abort may come at any time, also with a push or with the pending end already set, so the properties hold for more than the receive path produces. One pushed entry is picked at random and followed through the buffer with the number of real entries ahead of it. An abort in a cycle without a push turns the entry into ``{0, END_BAD}`` only while it is the newest unread entry. An abort with a push turns the pushed flit into the bad end (the receive path never does this, the unit testbench does).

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

``fv_credit`` holds two ``sbr_credit`` instances for one direction of a hop: the sender half of one and the receiver half of the other, so the owed tokens and the RACK reply are the real logic. The receive buffer is a counter read at free times, and a complete flit may also be discarded with a token returned. Each wire is an in-order queue of six items that moves its head at free times and may lose it. The sender starts a flit only when ``o_credit_ok`` is high, starts a marker only when ``o_marker_req`` is high, and does one of flit, marker or packet end per cycle, as the send path does. Framing errors at either end, RREQ, the 16th packet and loss of receive lock at the sender happen at free times. The timers count their full 1,024 cycles, and the proof by induction covers every state reached after any number of cycles, the starvation and retry timeouts included. The harness counts the wait of the outstanding marker itself. The sender gives a marker up in the 1,024th cycle after it, so a RACK that arrives one cycle later is stale. Loss of receive lock gives up a marker at once.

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

The proof is by k-induction at depth 1 with Bitwuzla. Without help, k-induction fails up to 24 steps on states that cannot be reached, for example a RACK on the wire whose free count exceeds what the buffer and the flits sent after its marker account for, next to a second reply with the same id still pending at the receiver. The helper assertions below exclude such states and are proved with the rest. They name registers inside ``sbr_credit`` (``waiting_r``, ``id_r``, ``timer_r``, ``flits_r`` and ``marker_req_r`` of the sender, ``rack_pending_r``, ``rack_id_r`` and ``rack_free_r`` of the receiver), so they must follow any change to them. In the table, n counts the flits started after the outstanding marker, f is the free count of its RACK, and I_a and T_a count the flits ahead of the marker and the tokens ahead of the RACK on their wires, I_b and T_b those behind. Where a sum is marked (equal), its two sides are equal as long as nothing has been lost since the marker was sent.

.. list-table::
   :header-rows: 1

   * - helper
     - invariant
   * - ``h_wires``
     - neither wire holds more than six items
   * - ``h_one_resync``, ``h_waiting``, ``h_sender``
     - the sender never waits on a marker with a new one requested, waits exactly while the harness has a marker outstanding, and then holds its id, its age in cycles and n (capped at 7)
   * - ``h_marker_last``, ``h_reply_last``, ``h_rack_last``
     - no marker travels behind the outstanding one, none is in flight once its RACK is pending or sent, and once its RACK is sent no other RACK is pending or behind it
   * - ``h_marker_sum``
     - while the marker is on the wire, C + I_a + O + U + T + n is at most 4, and I_b is at most n (equal)
   * - ``h_pending_sum``
     - while its RACK is pending, C + T + n is at most f, and I + O + U + f is at most 4 + n (equal)
   * - ``h_rack_sum``
     - while its RACK is on the wire, C + T_a + n is at most f, and I + O + U + T_b + f is at most 4 + n (equal)
   * - ``h_clean_idle``
     - after a clean resync, with no marker outstanding or requested, no marker or RACK is in flight or pending

The simulation checker bound into ``sbr_credit`` holds the properties of one instance (``a_credits_bound``, ``a_stale_rack_ignored``, ``a_rack_sets_count`` and a flit started only with ``o_credit_ok``) and the same count of the marker's wait. The sum needs both ends of a hop and is checked by the proof alone, as are the helpers.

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

Staging store
-------------

``fv_stage`` drives ``sbr_stage`` with the behavioural RAM from three free clients. The RAM's read data is valid only in the cycle after a read, as the macro gives it. The behavioural model is compiled only when ``SYNTHESIS`` is undefined, which also brings in the unit's own concurrent assertions, so the job reads the unit first with assertions ignored and the harness after it. No protocol is assumed: the clients may request the same bank in the same cycle.

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - ``a_shift_granted``
     - a commit engine request is granted in the same cycle
   * - ``a_grant_requested``, ``a_no_grant_in_reset``
     - a grant only answers a request, and nothing is granted in reset
   * - ``a_one_owner_0``, ``a_one_owner_1``
     - at most one granted client per RAM per cycle
   * - ``a_cmd_no_wait``, ``a_resp_no_wait``
     - a command engine request with no commit engine request on its bank, and a response builder request with neither of the others on its bank, are granted in the same cycle, so under the protocol the wait bound is zero cycles
   * - ``a_read_data_0``, ``a_read_data_1``
     - a word written in one cycle and read through the granted port in the next shows the written data in the cycle after the read

A general check of every word against its last write did not finish six steps from reset in two minutes with either solver, because the two 256-word arrays stay in the model. The checker bound into the unit testbench (``fv_stage_sva``) keeps a copy of both banks and checks every read of a written word.

Commit engine
-------------

``fv_iae_shift`` holds ``sbr_iae_shift`` with four segments. Commits start only when the engine is idle and not ending, with a segment below four and any length from 1 to 4,096. Stops and resets come at free times, also in the cycle of a start. The staging RAM is modelled as one tracked word of one bank, picked at random, and free data for every other word. Its read data is valid only in the cycle after a read and free in every other cycle, as the macro gives it.

The proof is by k-induction (depth 3, Yices), not PDR, which did not close the shift counts in 10 minutes. Helper assertions (``h_*``) tie the engine's state, bit index and scan register to the harness model, and they are proved with the rest. They name the engine's internal registers and state codes, so they must follow any change to them.

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - ``a_select_onehot``, ``a_select_segment``, ``a_strobe_selected``, ``a_one_strobe``
     - the select is one-hot or zero and names the commit's segment, and capture, shift and update come one at a time and only with that select
   * - ``a_capture_requested``, ``a_capture_first``
     - one capture pulse when requested, before the first shift
   * - ``a_shift_length``, ``a_shift_unbroken``, ``a_update_length``
     - the shift cycles of a commit are consecutive, never more than its length, and the update pulse comes only after exactly ``length`` of them
   * - ``a_update_not_stopped``, ``a_quiet_after_stop``
     - no update pulse in or after the cycle of a stop, and select, capture, shift and update are low from the cycle after the stop
   * - ``a_select_falls``, ``a_quiet_idle``, ``a_quiet_reset``
     - the select falls in the cycle after the update, and the segment and RAM ports are quiet while idle and after reset
   * - ``a_busy``, ``a_end_once``, ``a_end_busy``
     - ``o_busy`` is high from the cycle after the start up to the done or abort pulse, inclusive, and exactly one of the two ends a commit
   * - ``a_done_updated``, ``a_abort_stopped``
     - done follows the update pulse, and abort follows a stop (one in the start cycle included) with no update pulse
   * - ``a_bank``, ``a_last_chunk``
     - ``o_bank`` and ``o_last_chunk`` hold the commit's bank and ``(length - 1) / 256`` while busy
   * - ``a_progress``
     - done or abort comes at most ``length + 5`` cycles after the start
   * - ``a_ram_busy``, ``a_ram_bank``, ``a_write_in_length``
     - RAM requests only while busy, never in the landing slot, and writes only to words the length covers
   * - ``a_tdi_data``, ``a_write_data``, ``a_write_complete``
     - ``o_seg_tdi`` carries bank bit k in the k-th shift cycle, and each write of the tracked word carries the returned scan bits it covers, which are all in place when the commit is done

Repair chain engine
-------------------

``fv_repair`` holds ``sbr_repair`` with two instances of 16 and 12 words and two column bits, so a load is 6 bits. The serial data returning from the chain is free, so chain faults of every kind are included. The harness starts one chain operation at a time in any mode and, as the sequencer does, sends no allocator event and keeps the record still while the operation runs. Stop and watchdog expiry come at free times.

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - ``a_load_bits``
     - the first shift carries the load of the mode in order: instance 1 first, row bit 0 first, enable last, every enable off in clear mode, and the enable and row of every ALLOCATED instance or REPAIRED record entry in the other modes
   * - ``a_same_bits_twice``, ``a_shift_count``
     - the second shift repeats the bits of the first, and no operation shifts more than twice the load
   * - ``a_update_checked``
     - the update pulse comes only after both shifts and only if every bit returned in the second shift equals the bit sent at the same position of the first
   * - ``a_ok_updated``
     - ``o_chain_ok`` at the done pulse is high exactly when the update pulse was given
   * - ``a_update_not_stopped``, ``a_quiet_after_stop``, ``a_update_active``, ``a_shift_active``
     - no shift or update from the cycle after a stop or watchdog expiry until the next start
   * - ``a_busy``, ``a_busy_until_done``, ``a_progress``, ``a_quiet_reset``
     - busy covers the operation, which ends within twice the load plus 4 cycles, and nothing moves after reset

Sequencer
---------

``fv_seq`` holds ``sbr_seq`` with the real ``sbr_repair`` (the sizes of ``fv_repair``) and a march engine model that is busy from its start to a done pulse at a free time, reports fails only for instances of its group and for existing rows, and goes idle in the cycle after a stop. Wake request, power good, the start bit, the boot mode, the record and the chain's serial data are free. The boot mode, the watchdog exponent and the record stay constant while the sequencer runs, as the register file refuses writes then, and the exponent is at most 6 so that expiry is reached. Record rows fit ``ROW_W`` bits.

The stop bound is checked at the sequencer's inputs, after the two synchronizer cycles. From the third cycle after the request the sequencer and the chain engine are idle, so with the march engine's own stop time (one cycle in the model) the chain from the pin takes 5 cycles against the 64 allowed. The commit engine's part is one cycle after the stop pulse (``fv_iae_shift``).

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - ``a_ready_final``, ``a_ready_power``
     - ``o_mem_ready`` is high only while every live state is PASS, REPAIRED or UNREPAIRABLE, the march and chain engines are idle, and wake request and power good were high in the cycle before
   * - ``a_ack_rise``, ``a_ack_fall``, ``a_ack_needs_request``
     - the acknowledge rises only with memory-ready and with the request high, stays high while the request and power stay, and out of reset falls only after the request or power fell
   * - ``a_off_quiet``, ``a_off_stop``, ``a_off_unfinished``
     - from the third cycle after a power-off request, memory-ready, acknowledge and running are low, the march and chain engines are idle, no instance is ALLOCATED, and the stop pulse has been sent if a run was in progress or memory was ready
   * - ``a_off_no_update``, ``a_off_no_record``
     - no chain update pulse from the second cycle after the request, and no record write or record copy while power is off
   * - ``a_record_final``, ``a_record_not_expired``, ``a_timeout_running``
     - the record is written only from final live states and never in a run that expired, and expiry is reported only while running
   * - ``a_stop_once``, ``a_stop_after_fall``
     - the stop is high only in the cycle after a fall of wake request or power good, and a stop cycle is followed by a low stop unless one of them fell in it, so falls one cycle apart give one stop cycle each

The stop term of a run or ready state without power never raises the stop alone, because those states are entered only with power ok, so the first cycle without power in them is a fall. The cover points reach two stop cycles in a row (``c_stop_twice``) and three (``c_stop_thrice``), where power good falls, rises while the request falls, and falls again.

A chain update can still fall in the cycle after the request, because the chain engine decided it one cycle before the stop pulse reached it (``c_update_at_off``). That operation had already passed its check, so the update is not one caused by the stop.

The checker bound into ``tb_memctl`` checks running only once the march engine has been idle for a cycle, because the march stand-in of that testbench takes up to four cycles to stop.

Command engine and bad packets
------------------------------

``fv_iae_cmd`` holds ``sbr_iae_cmd`` with the staging store and its behavioural RAMs, the commit engine and the register file, sized at one instance, one segment, ``ADDR_W`` of 2 and one column bit. The RAM depth and the bank sizes are fixed by the package. The flit input is driven as the router delivers it. Outside a packet only a header or a lone bad end is taken, a packet takes at most 8 payload flits, and it ends good only with exactly the payload count of its header, which is at most 8. A bad end may be taken at any point of a packet, so a packet cut in its header, one cut in its payload and a stomped trailer are all included. Flit values, the no-route flag, the response queue's ready signals, the read-pending flags, the response builder's capture reads, power good, the stop, the segment data and busy bits, the APB side and every hardware input of the register file are free, and resets come at free times. The response builder is left out, and its request is observed at the engine's output.

A good packet is executed from the cycle after its end up to the next flit taken. Every other cycle after reset lies inside a packet, after a bad end or in an idle hub, and nothing may happen in it. The state before a packet is taken in the cycle its header is taken and compared in the cycle after a bad end.

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - ``a_no_access``, ``a_no_response``, ``a_no_commit``
     - no register access (write or read), no response request and no commit start outside the execution of a good packet
   * - ``a_landing_only``
     - outside the execution of a good packet the engine's staging port only writes the landing slot, so no copy reads the slot or writes a chunk
   * - ``a_bad_seq``
     - after a bad end the expected number, the last-zero bit, the replay-valid bit and the cached code equal their values at the packet's header
   * - ``a_bad_flags``
     - after a bad end the valid, captured and aborted flags equal their values at the header, with only the commit engine's own done and abort applied
   * - ``a_bad_regs``
     - after a bad end every stored register field equals its value at the header unless the APB side, an interrupt event or a record load wrote the register file in between
   * - ``a_own_write``, ``a_own_commit``, ``a_own_landing``, ``a_own_copy``
     - the write data and commit length of a good packet come from its own payload, landing word k carries its payload flit k, and its copy reads only landing words written since its header, so nothing a bad packet leaves in the engine is used later
   * - ``a_busy_no_start``
     - no commit starts when the named segment's busy bit was high in the cycle the commit was accepted
   * - ``a_busy_seq_kept``, ``a_busy_flags_kept``, ``a_busy_no_start_after``
     - a commit refused because its segment is busy leaves the sequence state and the bank flags as they were and starts nothing

The ``a_own`` properties rely on the payload count of a good packet, which the receiver takes from the header (interface specification, section "Packets"). Helper assertions check the same state cycle by cycle (``h_seq_kept``, ``h_flags_kept``, ``h_regs_kept``), hold the engine in its receive state wherever nothing may happen (``h_recv``) and tie the framing to the engine's in-packet bit (``h_open``). They name the engine's internal registers and its receive state code. The RAM contents reach no property and drop out of the model before PDR runs.

The cover points reach a lone bad end, a cut after the header and inside the payload, a stomped write with the current sequence number, a stomped load with all eight landing words written for a chunk that is not valid, a stomped commit the engine would accept, a stomped capture read that would answer OK, a commit done or abort inside a packet, a register write executed after a bad packet, and a commit refused for a busy segment that would otherwise be accepted.

The harness was run against copies of the engine with one line changed, and PDR found each change within 5 steps: a register write issued as its payload flit is taken (``a_no_access``, ``a_own_write``), the flags of a load applied at its bad end (``a_bad_flags``, ``h_flags_kept``) and the landing index cleared at a good end and not at the header (``a_own_landing``). The same three copies fail ``sva_engine`` in simulation, each on an assertion of the checker. Two more copies change the segment busy input, one that executes a commit whose segment is busy and one that reads the busy bit a cycle after the decision, and both fail ``a_busy_seq_kept`` at step 5.

The checker bound into the engine of ``tb_engine`` holds every property but the helpers and ``a_bad_regs``. The register file's part of ``a_bad_regs`` is checked by ``a_regs_kept`` in the checker bound into ``sbr_regs``: in the cycle after one out of reset with no packet or APB access, no interrupt event and no record load, no stored field has changed and no clear or start pulse is given. With ``a_no_access`` this gives ``a_bad_regs``. The testbench ends one random packet in 15 bad, half of them cut short, and its bad packet test sends writes, commits and capture reads with the current sequence number as lone bad ends, cut after the header and stomped, and loads cut after 0, 3 and 7 payload flits and stomped. These go against loaded chunks, a captured bank, a commit that ends during them and a commit stopped during them.

Link receiver
-------------

``fv_link_rx`` holds ``sbr_link_rx`` with its CRC and packet framing, and cuts off the Manchester decoder (the line input is tied low). The job reads ``dv/formal/fv_man_rx_cut.sv`` in place of ``sbr_man_rx``, and that module passes on free decoded events from the harness: a data bit with its value, a sync or a violation, at most one per cycle. The receiver is therefore proved for every sequence of decoded events, including events in consecutive cycles, which a real line never gives. Such events can bring an abort in the cycle of a push, and the harness then counts the packet as aborted, because the receive buffer turns the pushed flit into the bad end. The buffer-full input is free.

The harness tells data bits from code bits on its own (six code bits follow each sync, and a violation ends the code word). It follows the flits at the buffer port bit by bit and computes its own CRC-16 over the header and payload bits written, with the bit step of the interface specification. The trailer is taken as the 32 data bits after the last payload flit that the header's length announces, and each of its bits is compared in wire order with ``{16'h0000, crc}`` and with ``{16'h0000, ~crc}``.

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - ``a_good_crc``
     - an ``END_GOOD`` is pushed only when every trailer bit matched ``{16'h0000, crc}``, with ``crc`` the harness CRC of the header and payload flits pushed for that packet
   * - ``a_bad_crc``
     - an ``END_BAD`` is pushed only when the trailer did not match
   * - ``a_stomp_flag``, ``a_crc_flag``
     - the stomped flag comes exactly with an ``END_BAD`` whose trailer is ``{16'h0000, ~crc}``, and the CRC error flag exactly with every other ``END_BAD``
   * - ``a_end_complete``, ``a_body_counted``, ``a_head_length``
     - an end is pushed only inside a packet whose header was pushed, after exactly the payload flits of its length field and all 32 trailer bits, and no header with a length above 8 is pushed
   * - ``a_bits_in_order``, ``a_whole_flit``
     - bits enter the slot in wire order, a header or payload push follows all 32 bits, and only a header cut short starts again at bit 0, so the CRC covers exactly the pushed flits

Packets of every length from 0 to 8 payload flits are covered by the proof. The proof is by k-induction (depth 3, Yices). Helper assertions (``h_*``) tie the receiver's code word register, packet state, bit count, remaining length, CRC and trailer flags to the harness model, and they name those internal registers and state codes. PDR was run on a first form of the harness that compared the whole trailer word at the end, and had not finished after about five minutes.

The cover task fixes every header and payload bit except bits 20 and 21 (``FV_COVER``), because free bits under the CRC made the search several times slower, and it checks no cover point in the first 80 steps, where none can be reached.

The checker ``fv_link_rx_sva`` takes the decoded events from the decoder outputs inside ``sbr_link_rx``, so its bind names those signals.

Link transmitter
----------------

``fv_link_tx`` holds ``sbr_link_tx`` with its CRC and cuts off the Manchester encoder. The job reads ``dv/formal/fv_man_tx_cut.sv`` in place of ``sbr_man_tx``, and that module gives the bit time strobe at free cycles, as often as every cycle. The harness reads the half-bit pair on the encoder ports in the cycle after each strobe and decodes it as the line does: two high halves start a symbol, the next pair must be the rest of the sync, six code bits follow, and any other pair is a data bit. The flit stream, the send side state, the credit, stop and marker inputs are free, so the CRC is checked for whatever the source offers. Inserted symbols are limited to those the credit counter inserts (TOKEN, RREQ, XOFF, XON and RACK with free 0 to 4).

The end flit is taken at the bit time of the first trailer bit, and the harness tells that case from a discarded end or from an end that asks for ABORT by the data bit that follows. The trailer expected from then on is ``{16'h0000, crc}`` for ``END_GOOD`` and ``{16'h0000, ~crc}`` for ``END_BAD``, with ``crc`` the harness CRC of every data bit sent since START, and each trailer bit is compared as it leaves.

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - ``a_trailer_value``
     - a packet that ends with END sends as its last 32 data bits ``{16'h0000, crc}`` of all data bits before them if its end flit was ``END_GOOD``, and ``{16'h0000, ~crc}`` if it was ``END_BAD``
   * - ``a_end_after_trailer``, ``a_trailer_last``, ``a_trailer_at_flit_start``
     - END follows exactly the 32 bits of a trailer that started at a flit boundary with an end flit taken, and no data bit follows a whole trailer
   * - ``a_line_code``, ``a_code_parity``, ``a_data_in_packet``
     - every pair is a valid line code, every symbol has even parity, and data bits are sent only inside a packet

The proof is by k-induction (depth 3, Yices). Helper assertions (``h_*``) tie the symbol register, bit index, trailer state, end flag and CRC of the transmitter to the harness model as it stands once the pair of the last bit time is read, including the code word of the symbol in flight, so they too name internal registers. The cover task fixes flit data bits 31 to 2 (``FV_COVER``) and checks no cover point in the first 75 steps.

The checker ``fv_link_tx_sva`` takes the bit time strobe and the half-bit pair from inside ``sbr_link_tx``. Its stream is the real source of each testbench.

Logic BIST companion
--------------------

``fv_lbist`` holds the whole ``sbr_lbist`` with two chains (``NUM_CHAINS`` of 2). It is run as five jobs, ``fv_lbist_clock``, ``fv_lbist_window``, ``fv_lbist_busy``, ``fv_lbist_power`` and ``fv_lbist_cfg``, which read the same harness with one group of properties each (``FV_CLOCK``, ``FV_WINDOW``, ``FV_BUSY``, ``FV_POWER``, ``FV_CFG``), so that each model keeps only the logic that its properties reach.

The segment inputs come from a model of the hub's commit engine. It runs one commit at a time on one of the two segments: a select cycle, a capture if requested, one or more consecutive shifts with free data, the update, and the select low again in the cycle after the update. Capture, shift and update come only with the select. A commit may be cut at any step with no update, as a stop of the commit engine does. The next commit is decided no earlier than the cycle after an update, and a data commit only in a cycle with ``o_dat_busy`` low. Commit lengths are free, so a control commit may leave bits of an earlier commit or of a capture in its op and field. The power inputs, the chain outputs and resets are free in every cycle, so a power input may also fall for a single cycle. Every field takes every value that a WRITE can set, so windows of every S, N and I are covered, up to 41 cycles.

The harness reads four registers of the specification inside the companion: the control register (``u_ctrl.shift_r``), the state of the status (``u_seq.state_r``), the configuration fields (``cfg`` and ``mask`` of the top) and the generator G (``u_gen.gen_r``). The expected behaviour comes from the specification. The harness has its own two-stage synchronizers of the power inputs for the awake condition, takes the op, field and value from the control register at an update, checks a written value against the legal values of the fields table, and computes the window from S, N and I as the fields read back. A window starts in the first cycle a of state WINDOW. A data segment step counts as taken when ``o_dat_busy`` is low in state SCAN and the domain is awake, and u is the cycle of a taken data update.

The formal front end does not take ``$onehot``, which the control unit uses for the legal INTERVAL and RATE values, so these jobs read a copy of ``rtl/sbr_lbist_ctrl.sv`` in which ``make`` has written ``$onehot(x)`` as ``($countones(x) == 1)``.

.. list-table::
   :header-rows: 1

   * - property
     - check
   * - ``a_scan_stable_clock`` (clock)
     - ``o_scan_en`` never changes in a cycle with ``o_clk_en`` high
   * - ``a_settle_before``, ``a_settle_after`` (clock)
     - a capture pulse (``o_clk_en`` with ``o_scan_en`` low) comes at least S + 1 cycles after the last change of ``o_scan_en``, and ``o_scan_en`` changes at least S + 1 cycles after the last pulse
   * - ``a_pulse_in_window``, ``a_window_exit`` (clock)
     - capture pulses come only in state WINDOW, and a window is left only after a cycle with ``o_scan_en`` high, for BIST or SCAN, or by STOP, EXIT or a power abort
   * - ``a_quiet_outside_test`` (clock)
     - ``o_clk_en``, ``o_scan_en`` and ``o_chain_si`` are low whenever ``o_test_mode`` is low
   * - ``a_window_clock`` (window)
     - in a window ``o_clk_en`` is high exactly in the cycles ``a + 1 + S + kI`` for k from 0 to N - 1
   * - ``a_window_scan_en``, ``a_window_length``, ``a_window_pulses`` (window)
     - ``o_scan_en`` stays low in the window up to cycle ``r = a + 2S + (N - 1)I + 2``, in which it is high, the window lasts no longer, and it has given exactly N pulses by then
   * - ``a_busy_commit``, ``a_busy_scan`` (window)
     - ``o_dat_busy`` is high from u + 1 through r of the window that the data commit starts, and in SCAN it is low in every other cycle
   * - ``a_busy_reset``, ``a_busy_outside_scan`` (busy)
     - ``o_dat_busy`` is high in the cycle after a reset edge and in every state other than SCAN
   * - ``a_commit_window`` (busy)
     - the window of a data commit starts in cycle u + 2
   * - ``a_shift_trailing``, ``a_scan_shift_data`` (busy)
     - a chain shift (``o_clk_en`` with ``o_scan_en``) with ``o_dat_busy`` high outside BIST comes only in cycle u + 1 from the data shift in u - 1, and every chain shift in SCAN comes two cycles after a taken data shift
   * - ``a_power_quiet`` (power)
     - when a power input is low in the cycle that ends with edge k, ``o_test_mode``, ``o_scan_en``, ``o_clk_en`` and ``o_chain_si`` are low in the cycle that begins with edge k + 2
   * - ``a_power_aborted``, ``a_power_no_step`` (power)
     - the state is then ABORTED if test mode was high in cycle a and no EXIT was updated in it, and G takes no step in cycle a
   * - ``a_cfg_reset`` (cfg)
     - every field reads its reset value in the cycle after a reset edge
   * - ``a_cfg_kept``, ``a_cfg_written`` (cfg)
     - a field changes only in the cycle after a WRITE update to it that is taken (not in BIST, WINDOW or SCAN, domain awake, legal value), and then reads the written value, so no other op and no refused WRITE changes the configuration

``a_power_quiet`` proves the exact cycle of the specification, and with it the bound of 64 cycles. ``c_abort_tight`` reaches ``o_test_mode`` and ``o_clk_en`` still high in cycle a, so the bound cannot be one cycle shorter.

Settle cycles are given by the specification inside a capture window. A STOP, EXIT or power abort ends a window, and a start may then raise ``o_scan_en`` fewer than S cycles after the last pulse when its commit is short, so ``a_settle_after`` leaves out a change that follows a cycle outside BIST, WINDOW and SCAN after the last pulse. A first form of the harness found a power fall of one cycle in a window followed two cycles later by a START_BIST with a short commit.

``fv_lbist_window`` is proved by k-induction (depth 3, Yices). PDR had not finished the window and busy counts with the full field ranges after 6 minutes, and finished them in under 2 minutes with SETTLE at most 3 and INTERVAL at most 4. Helper assertions (``h_*``) tie the sequencer's phase, cycle count and pulse count to the window age, hold the phases allowed in each state, the busy flop, test mode by state, the synchronizer stages and the data commit's window, and they are proved with the rest. They name the sequencer's registers and phase codes, so they must follow any change to them. The other four jobs are full proofs with PDR. The companion's times in the results table are the longer of two runs of ``make -j2`` of its five jobs on the shared machine (101 and 126 s in all). The cover tasks take nearly all of it, and each proof takes 6 to 26 s.

The cover points reach the end of a compressed and of a logic BIST window, a window with S = 0, a rise of ``o_scan_en`` S + 1 cycles after the last pulse, a STOP in the cycle after a pulse, the trailing chain shift at u + 1, an abort in a window, a taken WRITE that changes a field, a START_BIST while idle and awake, and a WRITE refused in a run.

The checker ``fv_lbist_sva`` holds every property but the helpers, with the same models, and is bound into ``sbr_lbist`` with the same four registers. It checks from the first reset edge on, because the testbench starts the companion from random values. The ``sva_lbist_*`` regression entries run it in both simulators with the field, window, compressed scan, busy, stop, power, one-edge reset and random tests of the unit testbench, the random test also with 40 chains and the one-edge reset test also with the reset released at the clock edge. The checker reports no failure in any of them.

The jobs were also run against copies of the companion with one line changed. These are deliberate test bugs, made on copies and never in ``rtl/``. The table gives, for each copy, the jobs that fail and the first failing assertions with the step of the counterexample, from a bounded run of the job's assertions (Yices, 45 steps) unless the job's own proof is named. The same copies were run with the checker in the second simulator (every ``sva_lbist_*`` test but the one with 40 chains), and the last column names the checker's assertions that failed. Every assertion of the checker fails on at least one copy.

.. list-table::
   :header-rows: 1

   * - changed line
     - jobs that fail (step)
     - checker in simulation
   * - ``sbr_lbist_seq``: ``DRAIN_TICKS`` of 0, so a logic BIST window starts in the cycle of the last chain shift
     - clock: ``a_scan_stable_clock`` (26); window: ``h_drain_step`` (25)
     - ``a_scan_stable_clock``, ``a_pulse_in_window``, ``a_window_clock``, ``a_window_pulses``
   * - ``sbr_lbist_seq``: the last pulse goes straight to the last window cycle
     - clock: ``a_settle_after`` (17); window: ``a_window_scan_en`` (17)
     - ``a_settle_after``, ``a_window_scan_en``, ``a_busy_commit``, ``a_busy_scan``
   * - ``sbr_lbist_seq``: the count between pulses reloads from RATE
     - window: the induction fails on ``h_pulse``, so the proof is undecided; the bounded run had not reached a window with I and R different after 37 steps
     - ``a_window_clock``, ``a_window_scan_en``, ``a_busy_commit``, ``a_busy_scan``
   * - ``sbr_lbist_gen``: chain inputs not gated by the generator enable
     - clock: ``a_quiet_outside_test`` (11); power: ``a_power_quiet`` (11)
     - ``a_quiet_outside_test``, ``a_power_quiet``
   * - ``sbr_lbist_seq``: busy flop resets to 0
     - busy: ``a_busy_reset`` (1)
     - ``a_busy_reset``, ``a_busy_outside_scan``
   * - ``sbr_lbist_seq``: busy low in the drain cycle u + 1
     - window: ``a_busy_commit``, ``a_busy_scan`` (12)
     - ``a_busy_commit``, ``a_busy_scan``
   * - ``sbr_lbist_seq``: a data update also requests a chain step
     - window: ``h_drain_step`` (22); busy: nothing in 45 steps, because the step lands in cycle a as a pulse
     - ``a_scan_stable_clock``, ``a_window_clock``, ``a_window_pulses``
   * - ``sbr_lbist_seq``: a power abort does not drop ``o_clk_en``
     - power: ``a_power_quiet`` (9)
     - ``a_power_quiet``, ``a_pulse_in_window``, ``a_quiet_outside_test``, ``a_scan_stable_clock``
   * - ``sbr_lbist_seq``: a power abort enters STOPPED
     - power: ``a_power_aborted`` (8)
     - ``a_power_aborted``
   * - ``sbr_lbist_seq``: G steps in the abort cycle
     - power: ``a_power_no_step`` (8)
     - ``a_power_no_step``
   * - ``sbr_lbist_ctrl``: a WRITE of RATE sets INTERVAL
     - cfg, proof: ``a_cfg_kept``, ``a_cfg_written`` (42)
     - ``a_cfg_kept``, ``a_cfg_written``
   * - ``sbr_lbist_ctrl``: START_BIST also writes its field
     - cfg, proof: ``a_cfg_kept`` (39)
     - ``a_cfg_kept``
   * - ``sbr_lbist_ctrl``: WRITE taken in SCAN
     - cfg, proof: ``a_cfg_kept`` (25)
     - none, the tests write no field in SCAN
   * - ``sbr_lbist_seq``: ``o_scan_en`` kept at the start of a window
     - busy: ``a_shift_trailing`` (15); window: ``a_window_scan_en``, ``a_window_pulses`` (13)
     - ``a_shift_trailing``, ``a_window_scan_en``, ``a_window_pulses``
   * - ``sbr_lbist_seq``: settle count loaded with S - 1
     - clock: ``a_settle_before`` (14); window: ``h_settle`` (13)
     - ``a_settle_before``, ``a_window_clock``, ``a_window_length``, ``a_window_scan_en``, ``a_busy_commit``, ``a_busy_scan``
   * - ``sbr_lbist_seq``: the settle after the last pulse never ends
     - window: ``a_window_scan_en`` (18)
     - ``a_window_clock``, ``a_window_length``, ``a_window_scan_en``
   * - ``sbr_lbist_seq``: the window of a data commit starts in u + 3
     - busy: ``a_commit_window`` (13); window: ``h_drain_scan`` (12)
     - ``a_commit_window``
   * - ``sbr_lbist_seq``: ``o_clk_en`` follows the step request one cycle early
     - busy: ``a_scan_shift_data`` (21)
     - ``a_scan_shift_data``
   * - ``sbr_lbist_ctrl``: the masks reset to all ones
     - cfg: ``a_cfg_reset`` (1)
     - ``a_cfg_reset``
   * - ``sbr_lbist_seq``: ``o_scan_en`` not raised in the last window cycle
     - clock: ``a_window_exit`` (19)
     - ``a_window_exit``, ``a_window_scan_en``, ``a_pulse_in_window``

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
     - k-induction, full, depth 1 (Bitwuzla)
     - proved, covers reached in 5 to 11 steps
     - 27 s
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
   * - ``fv_stage``
     - two banks of 256 x 32, behavioural RAM
     - k-induction, full, depth 2 (Yices)
     - proved, covers reached in 1 to 2 steps
     - 1 s
   * - ``fv_iae_shift``
     - 4 segments, lengths 1 to 4,096
     - k-induction, full, depth 3 (Yices)
     - proved, covers reached in 1 to 39 steps
     - 40 s
   * - ``fv_repair``
     - 2 instances, 6-bit load
     - PDR, full
     - proved, covers reached in 12 to 17 steps
     - 41 s
   * - ``fv_seq``
     - 2 instances, real allocator and chain engine, march engine model
     - PDR, full
     - proved, covers reached in 3 to 21 steps
     - 24 s
   * - ``fv_iae_cmd``
     - 1 instance, 1 segment, two banks of 256 x 32, behavioural RAM
     - PDR, full
     - proved, covers reached in 2 to 38 steps
     - 57 s
   * - ``fv_link_rx``
     - receiver with CRC, decoder cut off, 0 to 8 payload flits
     - k-induction, full, depth 3 (Yices)
     - proved, covers reached in 86 to 118 steps
     - 221 s
   * - ``fv_link_tx``
     - transmitter with CRC, encoder cut off, free stream
     - k-induction, full, depth 3 (Yices)
     - proved, covers reached in 75 to 113 steps
     - 182 s
   * - ``fv_lbist_clock``
     - companion with 2 chains, every field value
     - PDR, full
     - proved, covers reached in 17 to 26 steps
     - 47 s
   * - ``fv_lbist_window``
     - companion with 2 chains, every field value
     - k-induction, full, depth 3 (Yices)
     - proved, covers reached in 18 to 32 steps
     - 125 s
   * - ``fv_lbist_busy``
     - companion with 2 chains, every field value
     - PDR, full
     - proved, covers reached in 22 steps
     - 24 s
   * - ``fv_lbist_power``
     - companion with 2 chains, every field value
     - PDR, full
     - proved, covers reached in 9 to 14 steps
     - 12 s
   * - ``fv_lbist_cfg``
     - companion with 2 chains, every field value
     - PDR, full
     - proved, covers reached in 6 to 12 steps
     - 30 s

The credit proof relies on its helper invariants, because PDR did not converge on it: runs with wires of six and of four items were stopped after 12 to 15 minutes without a result. The time of ``fv_credit`` is that of ``make formal-fv_credit`` alone on a machine shared with other jobs (23 to 27 s in two runs). The induction takes 5 to 9 s of it, and the cover task runs beside it for the rest. Each harness was also run against a unit with one line changed (the retag slot of the buffer, the freed-slot pulse, the route release of the router, the round robin of the merge and the id check of the RACK), and each change was caught. The same was done for the new jobs with a bounded run: the update pulse not withdrawn on a stop in the commit engine (``a_update_not_stopped``), the update given without the check in the chain engine (``a_update_checked``, ``a_ok_updated``), the command engine granted over the commit engine (``a_one_owner_1``) and the acknowledge held without power (``a_ack_needs_request``) were all caught. The full credit proof fails its induction when the owed tokens are kept at a marker (``a_owed_model``), when the flit of the RACK cycle is left out of n (``a_rack_sets_count``), when the RACK reports one free slot too many (``h_pending_sum``) and when a marker is given up one cycle early (``h_waiting``). Removing the clamp of ``min(C + 1, 4)`` is not caught, because the model's wires lose symbols but never forge a TOKEN, so a TOKEN never finds C at 4. Removing the final-state condition from memory-ready is not caught, because the sequencer reaches the ready state only with final states, so the condition is redundant.

Both link jobs spend nearly all their time in the cover task, whose deepest trace is a good packet with one payload flit, and the proofs take a few seconds. Their times are from one run of ``make formal-fv_link_rx`` and ``make formal-fv_link_tx`` side by side on the shared machine. The link harnesses were also run against a unit with one line changed, as a bounded run with the helper assertions left out and the cover constraints on. A receiver that ignores a mismatch in trailer bit 7 failed ``a_good_crc`` at step 86, and a transmitter that no longer inverts the CRC after the first bit of a bad end's trailer failed ``a_trailer_value`` at step 75. With the helpers kept, the first change makes the induction step fail on ``h_match``, so the job fails as well.
