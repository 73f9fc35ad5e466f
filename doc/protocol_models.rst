Protocol models
===============

Two Murphi models check the link credit protocol and the sequence rule of the instrument access engine at the smallest sizes at which their messages collide. Both are written from the interface specification (Credit flow control, Resync and Sequence numbers), not from the RTL. ``make model`` builds them with Rumur, compiles the verifiers with ``-O2 -mcx16`` and runs each under a 300 s limit in ``build/model/``. The target fails on any violated property, error or time-out.

Credit and resync model
-----------------------

``dv/murphi/sbr_credit.m`` holds one direction of one hop: the sender, the receiver and the two wires between them. Both wires are in order and either can lose any message. A lost flit or symbol on the forward wire is always seen by the receiver as a framing error, because the receiver counts bits and a damaged symbol fails its sync or parity. A lost symbol on the backward wire is either silent or seen by the sender as a framing error on its own receive wire.

.. list-table::
   :header-rows: 1

   * - part
     - state
   * - sender
     - credit counter C, send side UP or DOWN, flits left in the packet, ABORT owed, resync idle, pending or waiting, resync id, flits started after the marker (n), trigger merged during the wait, XOFF stop
   * - forward wire
     - up to depth + 3 messages: header (with a payload length of 0 or 1), payload, trailer, ABORT, RESYNC(id)
   * - backward wire
     - up to depth + 5 messages: TOKEN, RACK(id, free), RREQ, XOFF, XON
   * - receiver
     - occupied slots O, owed tokens U, packet state (between packets, in a packet, discarding to the next START), stop request

START and END travel with the header and trailer. A corrupted START makes the header a discarded flit and a corrupted END follows a stored trailer with a framing error. Every other event is a rule that can fire at any time: a buffer read, a token sent, the 16th packet (any trailer may be the 16th), noise on either wire, the credit wait timeout while C is 0, the retry timeout, the send side going DOWN (its receive wire silent for 32 bit times, which empties the backward wire), and a reset of the receiving hub, which empties both wires and the buffer and either drops the sender to DOWN or gives it a framing error.

Checked properties:

* The buffer never overflows (a flit never finds it full) and C + I + O + U + T never exceeds the depth.
* After a RACK with no loss since its marker, C + I + O + U + T equals the depth, and it stays equal until the next loss or marker.
* A RACK is taken only for the current marker, so a stale RACK is ignored.
* A RACK never finds n above free and never lowers C, so the clamp in C = max(free - n, 0) is never used.
* A TOKEN never finds C at the depth, so the clamp in C = min(C + 1, 4) is never used.
* A header starts only between packets and never while an XOFF that was received holds, and an ABORT ends a packet cut by DOWN.
* Liveness: from every reachable state the sender can start a flit again, and C + I + O + U + T can return to the depth with the link UP.

Message kinds a state does not expect are errors: START inside a packet, a payload flit or trailer outside a packet, ABORT outside a packet, and a RACK with the current id while the send side is UP with no marker outstanding.

Sizes and what the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer depth is 2 instead of 4. At depth 4 an earlier form of the model, which kept an outstanding marker across DOWN, had covered 32 million states without finishing in 300 s. At depth 2 a packet of two or three flits still fills the buffer, tokens cross markers and RACKs, and every resync trigger meets every loss, so the collisions remain. Packets carry at most one payload flit, and the 16-packet interval is replaced by a choice at every trailer.

Time is not modelled. Three rules stand in for it:

* The retry timeout fires only when no marker is on the forward wire and no RACK on the backward wire, because a marker and its RACK cross the link in well under 1,024 cycles.
* At most four flits start between a marker and its retry timeout, because a flit takes 256 cycles.
* XOFF is repeated only when no XOFF is on the backward wire, and the lease expires only when no XOFF is in flight and either the stop request has cleared or an XOFF has been lost.

The model leaves out receive lock (a marker that arrives while the receiver is not locked counts as a lost marker), a reset of the sending hub, forged symbols (a damaged symbol that decodes as another valid one) and therefore the buffer-full drop, CRC failures (they change no credit), and the payload contents.

Decisions
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - question
     - decision
   * - marker decoded in the cycle a slot is read
     - O is taken before the read and the token for that slot stays owed. Taking O after the read is also correct if the token is then not owed, but never both.
   * - when free and U are taken
     - both in the cycle the marker is decoded. The RACK may leave later, but its free value does not change after decode.
   * - flit started in the cycle a RACK is decoded
     - it counts in n, so C = free - (n + 1)
   * - RACK with n above free
     - C = 0 (the clamp). It cannot happen without forged symbols.
   * - trigger while a resync is outstanding
     - remembered, and a fresh resync starts after the RACK. A retry marker covers it, so a retry clears it.
   * - resync id
     - every marker carries a new id, the fresh resync after a RACK and the first training marker after DOWN included
   * - send side goes DOWN with a marker outstanding
     - the marker is given up (C = 0, n dropped) and the next marker carries the other id
   * - TOKEN while DOWN
     - ignored. Counting it is also safe, because the RACK overwrites C.
   * - RACK with an id other than the current one, or while DOWN before the marker is sent
     - ignored
   * - START while discarding
     - ends the discard and starts a packet
   * - ABORT while discarding
     - ignored

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - run
     - states
     - rules fired
     - time
     - result
   * - depth 2, 2 threads
     - 3,396,796
     - 29,525,783
     - 105 s
     - no error
   * - depth 2, 8 threads (``make model``)
     - 3,396,796
     - 29,525,783
     - 97 s
     - no error
   * - depth 4, 8 threads
     - over 32,000,000
     - over 36,000,000
     - stopped at 300 s
     - no error up to then

Counterexamples
~~~~~~~~~~~~~~~

C1. The resync id toggles only on a retry. Seen with the id kept for a fresh resync and for the first marker after DOWN. The sender sends RESYNC(1) and then a header and trailer (n = 2, C = 0). Its receive wire drops to DOWN, so the marker is given up and C = 0. On relock it sends RESYNC(1) again with n = 0. The RACK(1, free) answering the first marker arrives and is taken for the second, so C = free while the two flits are still in flight or in the buffer, and C + I + O exceeds the depth. The fix is the id decision above.

Directed test ``link_model_c1``: port B holds its buffer, and its RACK to the marker after the 16th packet is replaced by IDLE. After the 17th packet the wire from B to A is cut until A's send side is DOWN, then restored. A's training marker must carry the other id. A late RACK(old id, 4) is then placed on the wire after the new marker, and once the link is UP again A must hold 0 credits while B holds four flits.

C2. Same-cycle marker and read. Seen when O is taken after a slot read in the marker cycle and the token for that slot stays owed. With one flit in the buffer, the read and the marker decode in one cycle give RACK(id, 4) and one TOKEN, so C ends one above the free slots.

Directed test ``link_model_c2``: with port B's buffer held, a forged RREQ makes port A send a marker, and B reads one slot at an offset from 12 cycles before to 12 cycles after the marker reaches it, one offset per step. After each step A must hold three credits with one flit left in B's buffer.

C3. Free taken when the RACK is sent. Seen when U is cleared at decode but free is taken when the RACK leaves. A flit that follows the marker and arrives before the RACK starts is counted in free and in n, so the RACK takes back a credit and one slot stays unused until the next resync. By the same rule a slot read in that window would be counted in free and owed a token as well.

Directed test ``link_model_c3``: with port B's buffer held, a forged RREQ makes port A send a marker followed by a packet. B's RACK is replaced by IDLE, and a RACK carrying the free slots at the marker is placed on the wire only after the flit sent after the marker has arrived. A's credits plus the flits held in B must then equal 4.

C4. Retry timeout shorter than the marker round trip. Seen when the retry may fire with the marker or its RACK still on a wire. After two retries the id repeats, and the RACK of the first marker is taken as the answer to the third. This is why the timeout (1,024 cycles) must stay above the marker and RACK round trip, which is under 300 cycles.

Directed test: none, because the timeout is a constant, and no test measures the marker and RACK round trip. ``link_perf_fast`` and ``link_perf_slow`` check that the credit round trip of a flit and its TOKEN stays under 512 cycles.

Sequence model
--------------

``dv/murphi/sbr_seq.m`` holds a tester, one hub and a lossy in-order wire in each direction (up to three commands and three responses in flight). The tester sends one state-changing operation at a time. It sends a copy again whenever it likes (a timeout shorter than the round trip included), moves to the next operation on OK with a matching sequence number, ignores responses with another number, and on SEQ_ERR takes the expected value from the detail field and sends the same operation again with it. The hub applies the sequence rule with its replay-valid bit. A command can be lost, or dropped by the engine for a CRC failure with no response, and the hub can be reset at any time, which clears its expected value, replay-valid bit and cached response.

Checked properties:

* No operation runs twice between two hub resets.
* An OK always answers an operation that ran (the original or its cached response).
* No hub reset that undid an operation the tester had seen confirmed goes unnoticed: every OK after such a reset is preceded by a SEQ_ERR that tells the tester about it. A stale copy of the first operation after a reset may run again after a second reset, because it restores all that the second reset undid.
* Liveness: from every state the tester can complete an operation.

The sequence space is 4 values instead of 256. Value 3 plays 255 and value 0 plays 0, so the replay of 255 after a wrap and the collision of the reset value with the next tester number both occur. The model leaves out idempotent commands (they have no sequence check), BUSY, BAD_OPCODE and BAD_LEN (they change no sequence state), and more than one hub.

Decisions
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - question
     - decision
   * - value after 255
     - 1. The expected value is 0 only after reset, so a tester that wraps never sends 0 to a hub that has not been reset.
   * - replay match
     - the hub keeps the last executed number L and replays when seq equals L and replay-valid is set. E - 1 no longer names it after the wrap from 255 to 1.
   * - tester on SEQ_ERR with expected 0 and replay-valid clear
     - the hub was reset. The tester restores its state and sends the operation again with sequence 0.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - run
     - states
     - rules fired
     - time
     - result
   * - 4 values, wrap to 1, replay-valid bit
     - 5,421
     - 19,141
     - under 1 s
     - no error

Counterexamples
~~~~~~~~~~~~~~~

S1. Reset at the wrap goes unnoticed. Seen with the expected value wrapping from 255 to 0. The tester completes the commands numbered 252 to 255 (0 to 3 in the model) and sends the next with sequence 0. The hub is reset before it arrives, so its expected value is 0, and it executes the command and answers OK. The tester goes on with 1, 2 and so on and never learns that the reset undid every earlier register write. The fix is the wrap decision above.

Directed tests: ``unit_engine`` writes up to sequence 255 and checks that the expected value moves to 1, that a retry of 255 gets the cached answer and that 0 then gets SEQ_ERR. ``chain_seq_wrap`` does the same with 260 pipelined writes to hub 1 and ends with a reset of the hub, after which the retry of its last write gets SEQ_ERR with expected 0.

S2. Replay from an empty cache (the case of the design review). Seen without the replay-valid bit. The tester sends a command with sequence 255 (3 in the model), the hub is reset before it arrives, and 255 equals the reset expected value minus one, so the hub answers OK from an empty cache without running it.

Directed test in ``unit_engine``: a write with sequence 255 executes, the hub is reset, and the retry must get SEQ_ERR with detail 0 while the register keeps its reset value. A write with sequence 0 then executes.

S3. Stale retry after a second reset. Allowed, not a fault. The first operation after a reset (sequence 0) is sent twice. The first copy runs and is confirmed, the hub is reset again before the second copy arrives, and the second copy runs again. Its effect was undone by the reset, so running it again restores the state the tester expects, and the next command (sequence 1) then matches.

Directed test: none. ``chain_seq_reset`` sends sequence 0 twice after a reset, without a second reset between the copies.
