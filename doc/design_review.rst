Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it step by step and reported faults they could show. A second review
of the plan added cases R1 to R5. The table keeps each failing case, its
severity, the fix now in the specification, and the test or run that covers
it. A row whose test is not written yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - An instance repaired at row 17 by an earlier run starts a new run with the old repair active, reads row 17 through the spare and ends PASS. The chain then disables the spare while memory-ready rises.
     - high
     - Every run first loads, checks and updates a chain with every enable off.
     - not written yet (march and repair units not built)
   * - DR2
     - A SHIFT_LOAD into the bank being committed overwrites words the commit has not shifted yet. Its CRC then fails, but the commit has already used the words.
     - high
     - The bank is decided at the header. A load or read naming the bank in commit answers BUSY and its flits are drained with no effect.
     - not written yet (commit engine not built)
   * - DR3
     - A SHIFT_READ waits behind a long forwarded response, a SHIFT_LOAD of the same chunk lands first, and the read returns the new pattern with a good CRC.
     - high
     - A load or commit naming a bank that a queued or active read still reads waits for the read's last word.
     - not written yet (commit engine not built)
   * - DR4
     - A second SHIFT_COMMIT is accepted while the single commit engine still shifts the first, so one of them loses its update.
     - medium
     - A commit is accepted only while the commit engine is idle, otherwise BUSY without advancing the sequence.
     - not written yet (commit engine not built)
   * - DR5
     - A watchdog expiry raises memory-ready while the march engine still writes, or power-off leaves a 4,096-bit commit shifting into an unpowered segment.
     - high
     - Watchdog expiry and power-off stop the march, chain and commit engines within 64 cycles with no update pulse. Memory-ready also needs the engines idle. An aborted commit makes SHIFT_READ answer ABORTED.
     - not written yet (sequencer not built)
   * - DR6
     - With one register for the record and the live state, a power-off during a re-run leaves NOT_RUN in the record, a firmware write drops a repair just found, and a reload cannot mark REPAIRED as re-verified.
     - high
     - Separate live state with ALLOCATED, and a record written only when a run completes and writable only while the sequencer is idle. A reload falls back to BIST on an invalid entry.
     - not written yet (sequencer not built)
   * - DR7
     - A commit with sequence 255 is lost as the hub is reset. The retry then matches the "last executed" value 255 and gets a cached answer although it never ran.
     - high
     - A replay-valid bit, cleared by reset and set by the first executed state-changing command.
     - see `Findings of the protocol models
-------------------------------

The Murphi models described in the protocol model notes found two faults in
the plan after this review. Both changed the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - A sender gives up a marker when its receive side drops, trains again with a marker of the same id, and takes the late RACK of the first marker for the second while two flits are still in flight, so its credits exceed the buffer.
     - high
     - The id toggles with every marker sent, and a marker requested but not sent takes no id.
     - ``link_model_c1``, ``link_lock_loss``, ``unit_credit``
   * - S1
     - The tester's numbering wraps from 255 to 0 just as the hub is reset, so the hub expects 0, executes the command and the reset goes unnoticed.
     - high
     - The expected number skips 0 after 255, so 0 is expected only after a reset.
     - ``unit_engine`` (wrap and reset), ``chain_seq_wrap``

Coverage of this landing
------------------------

The tests below are in the regression list and run under both simulators in
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - id
     - tests
   * - DR7
     - ``chain_seq_reset`` resets a hub between a REG_WRITE and its retry and expects SEQ_ERR with expected 0; ``unit_engine`` does the same at sequence 255; the sequence model ``dv/murphi/sbr_seq.m`` (``make model``, outside CI) finds this case when the replay-valid bit is taken out.
   * - R4
     - ``chain_xoff_dn`` stops hub 0's downstream port while hub 1 sends a response and then clears the stop with a REG_WRITE; ``link_xoff_boundary`` checks that a sender stops only between packets.
   * - R5
     - ``unit_link_rx`` puts a violation into a header flit and expects no bad end; the formal proof of the receive buffer (``make formal``, outside CI) shows that a bad end never changes an earlier packet's entries.
