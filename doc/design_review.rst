Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it step by step and reported faults they could show. A second review
of the plan added cases R1 to R5, and a review of the changed staging store
added L1, and the plan of the logic BIST companion had a review of its own
(LB1 to LB5). Three defects found in the RTL after it was written (F1 to F3)
are kept in the same form. The tables keep each failing case, its severity, the
fix now in the specification, and the test or run that covers it. Every test
named here is in the regression list and runs under both simulators in
``make test``, unless its row says otherwise.

First review
------------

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
     - ``chain_mem_repair_again`` (a run by the start bit, a new wake with the old repairs in the latches and runs from random latch contents each repair the same rows again), ``unit_memctl_boot``
   * - DR2
     - A SHIFT_LOAD into the bank being committed overwrites words the commit has not shifted yet. Its CRC then fails, but the commit has already used the words.
     - high
     - The bank is decided at the header. A load or read naming the bank in commit answers BUSY and its flits are drained with no effect.
     - ``chain_shift_dr2``, ``unit_engine``
   * - DR3
     - A SHIFT_READ waits behind a long forwarded response, a SHIFT_LOAD of the same chunk lands first, and the read returns the new pattern with a good CRC.
     - high
     - A load or commit naming a bank that a queued or active read still reads waits until the read's last word has been sent.
     - ``chain_shift_dr3``, ``unit_engine``
   * - DR4
     - A second SHIFT_COMMIT is accepted while the single commit engine still shifts the first, so one of them loses its update.
     - medium
     - A commit is accepted only while the commit engine is idle, otherwise BUSY without advancing the sequence.
     - ``chain_shift_dr4``, ``unit_engine``
   * - DR5
     - A watchdog expiry raises memory-ready while the march engine still writes, or power-off leaves a 4,096-bit commit shifting into an unpowered segment.
     - high
     - Watchdog expiry and power-off stop the march, chain and commit engines within 64 cycles with no update pulse. Memory-ready also needs the engines idle. An aborted commit makes SHIFT_READ answer ABORTED.
     - Commit stopped by power-off: ``chain_shift_dr5``, ``chain_shift_dr5_wake``, ``unit_shift_stop``. March and chain engines: ``chain_mem_off_first``, ``chain_mem_off_chain``, ``chain_mem_off_rerun``, ``chain_mem_watchdog``, ``unit_memctl_power``, ``unit_memctl_watchdog``, ``unit_bist_stop``. Commit stopped by the watchdog: ``chain_mem_watchdog_commit``.
   * - DR6
     - With one register for the record and the live state, a power-off during a re-run leaves NOT_RUN in the record, a firmware write drops a repair just found, and a reload cannot mark REPAIRED as re-verified.
     - high
     - Separate live state with ALLOCATED, and a record written only when a run completes and writable only while the sequencer is idle. A reload falls back to BIST on an invalid entry.
     - ``chain_mem_reload_after_off``, ``chain_mem_record_write``, ``chain_mem_reload``, ``chain_mem_reload_invalid``
   * - DR7
     - A commit with sequence 255 is lost as the hub is reset. The retry then matches the "last executed" value 255 and gets a cached answer although it never ran.
     - high
     - A replay-valid bit, cleared by reset and set by the first executed state-changing command.
     - ``unit_engine`` (a write at sequence 255, a reset, then its retry). ``chain_seq_reset`` resets a hub between a write and its retry at a low sequence number. The sequence model (``make model``, outside CI) finds the case when the replay-valid bit is taken out.
   * - DR8
     - Boot of 8 x 2,048 x 32 with seven or eight instances repaired needs 184,320 cycles when reads are served one instance per cycle, above the bound of 174,032.
     - high
     - Reads are broadcast like writes, each instance holds its read data, and the single comparator steps through the held lanes while the next write goes out.
     - ``chain_mem_boot_seven``, ``chain_mem_boot_all8`` (cycles from wake to memory-ready against 174,032), ``unit_bist_march_c_k8``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A commit uses chunks 0 to 15. The tester then reloads the bank for a shorter commit, one load is lost on the wire, and the next commit shifts the stale chunk from the earlier pattern because its valid bit survived.
     - high
     - An accepted commit clears every valid bit of its bank.
     - ``chain_shift_r1``, ``unit_engine``
   * - R2
     - A SHIFT_LOAD whose CRC fails, or whose corrupted header names a bank with capture data not yet read or another hub, writes over live bank data.
     - high
     - Each bank has its own RAM with a landing slot. A load writes the slot and copies it into the chunk only when its packet ends good.
     - ``chain_shift_r2``, ``unit_engine``
   * - R3
     - A reload meets a chain check failure, yet the record is copied into the live state and memory-ready rises with repairs that never reached the SRAMs.
     - high
     - On a chain check failure during a reload no update pulse is given, nothing is copied, and a BIST run is made instead.
     - ``chain_mem_reload_chain``, ``unit_memctl_reload``
   * - R4
     - XOFF arrives while a response is half sent. The sender stops mid-packet and the packet port of the receiver hangs.
     - high
     - A sender stops only at a packet boundary.
     - ``chain_xoff_dn``, ``link_xoff_boundary``
   * - R5
     - A framing error in packet B's header retags packet A's trailer, which waits in the buffer, as a bad end.
     - high
     - A packet ends bad only if its own header entered the buffer.
     - ``unit_link_rx`` (a violation in a header flit) and the formal proof of the receive buffer (``a_earlier_kept``, ``make formal``)

Review of the landing slot
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - Load 1 (bank 0, chunk 0) ends good while the response queue is full, so the engine stalls on its trailer. The receive buffer fills with load 2's header and first words (bank 0, chunk 1). When the copy of load 1 starts, load 2's words land in the same slot on the same one-port RAM, and either chunk loses data while both loads answer OK.
     - high
     - The copy is part of the load's execution. The engine takes no further flit until the copy's last write, each RAM port has one owner per cycle, and the copy moves read data straight to write data.
     - ``unit_engine`` (three loads of one bank behind a response path held for 300 cycles), ``chain_shift_l1`` (two loads to hub 1 held behind its stopped upstream send side, then committed and read back), and the one-owner assertion of the staging store in every run

Findings of the protocol models
-------------------------------

The Murphi models described in the protocol model notes found two faults in
the plan after the first review. Both changed the specification.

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

Defects found in the RTL
------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - Hub of 4 instances. In wake 1 a BIST run finds row 17 of instance 2 failing and repairs it. In wake 2, in boot mode 1, the watchdog expires before the reload's chain update. Memory-ready rises with ``LIVE[2]`` REPAIRED and its timeout flag clear, although no repair was shifted into the chain in this wake.
     - high
     - A reload first makes every live state NOT_RUN with row 0 and its timeout flag clear, as a BIST run does. An expiry before the copy then leaves every instance UNREPAIRABLE with its timeout flag.
     - ``chain_mem_reload_expiry``, ``unit_memctl_watchdog``
   * - F2
     - A build with ``ADDR_W`` of 10 or less and the default instance size of 2,048 words never selects an instance in the march, so every instance passes untested.
     - high
     - ``MEM_WORDS`` defaults to 2^ADDR_W, and elaboration refuses an instance size that does not fit ``ADDR_W``.
     - ``unit_bist_default_size``
   * - F3
     - A hub with its wake acknowledged is reset for one cycle. At the next edge ``assert_ack_fall`` compares the acknowledge with its value from before the reset edge, finds a fall with the request and power still high, and stops a simulation with assertions on. When the reset is released by a nonblocking assignment at its last edge, as a reset synchronizer does, a simulator can also read ``disable iff`` as already released at that edge, start an attempt there with the values from before it and check it against the reset values one edge later. Properties of the line encoder, router, response merge, sequencer, register file, APB slave, command engine, response builder, commit engine, staging store and companion, and of the checkers of the credit counter, receive buffer, router, merge, command engine, register file and staging store, failed in that way.
     - medium
     - The acknowledge check accepts a reset as a cause of the fall. Every property that spans edges has ``i_rst_n`` at the head of its antecedent, and the few single-edge checks of outputs that the reset holds low accept a low ``i_rst_n``. Only simulation code changed, and the synthesized netlists are unchanged.
     - ``chain_mem_reset_awake_hub0`` to ``_hub2``, ``chain_mem_reset_short_hub0`` to ``_hub2``, the ``*_reset_short`` and ``*_reset_edge_*`` unit entries, ``unit_rx_fifo_reset_*``, ``unit_credit_reset_*``, ``unit_router_reset_*``, ``link_reset_one_*``, ``link_reset_pulses_*``, ``unit_memctl_reset_power``, ``unit_memctl_reset_expiry``, ``unit_memctl_regs_reset*``, ``unit_engine_reset_edges``, ``unit_shift_reset_edges``, ``unit_lbist_reset_short_*``, ``unit_lbist_reset_edge_*``, ``unit_lbist_reset_refused_*``, the ``chain_*_at_edge`` entries, and their ``sva_*`` entries
   * - F4
     - In a wake, ``i_wake_req`` falls and ``i_pwr_good`` falls one cycle later, or the other way round, during a run or with memory ready. Each fall raises the sequencer's stop for one cycle, so the stop is high in two cycles in a row, and ``assert_stop_pulse`` (one stop cycle at a time) stops a simulation with assertions on. The outputs and registers are as specified.
     - medium
     - The property states the rule of the logic: a stop cycle with no new fall of a power input is followed by a low stop. The engines take the stop as a level, so the logic is kept, and the synthesized netlists are unchanged. The sequencer proof checks that every stop cycle follows a fall and that a stop cycle without a new fall ends the stop.
     - ``chain_mem_falls_apart_hub0`` to ``_hub2``, ``unit_memctl_power_apart``, ``unit_memctl_power_random_1`` to ``_3``, ``unit_lbist_power_apart``, their ``sva_*`` entries, and ``fv_seq``

Review of the logic BIST companion
----------------------------------

The plan of the logic BIST companion was read by a reviewer who had no part
in it, with the requirements and the whole architecture, before its RTL was
written. Each fix below is in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LB1
     - A domain with a working clock of 240 MHz has a legal path of 3.5 ns. Two capture pulses on consecutive hub edges, 2.08 ns apart, fail the signature of a die with no defect on every run.
     - high
     - A capture interval field spaces the pulses 1, 2, 4 or 8 hub cycles apart. Compressed scan shifts at the hub clock, and the specification says so.
     - ``chain_lbist_lb1`` (the domain model's two-cycle path passes at interval 2 and fails at interval 1, and a slow-to-rise fault on a one-cycle path is caught at interval 2), ``unit_lbist_window``
   * - LB2
     - The hub, with its companion on the same reset, is reset alone in mid-run while the domain stays awake. ``o_test_mode`` falls and the domain returns to functional control with scan data in every flip-flop.
     - medium
     - Every fall of ``o_test_mode`` (EXIT, power abort, reset of the companion) must hold the domain's reset until its next wake. The rule belongs to the domain, and the domain model keeps it.
     - ``chain_lbist_reset`` (outputs low from the second reset cycle, the domain model held in reset, a later run passing), ``unit_lbist_reset_run`` (also a control-segment access in the first cycle after reset)
   * - LB3
     - A data commit is accepted between the previous commit's update pulse and the start of its capture window, because busy followed the window only. Its capture clears the generator and its shifts fall into the earlier pattern's window, and both commits answer OK.
     - medium
     - Busy rises in the cycle after the data segment's update pulse and holds through the trailing chain shifts and the window. The hub samples ``i_seg_busy`` when it decides a commit.
     - ``chain_scan_lb3`` and ``chain_scan_lb3_hub2`` (commits sent back to back through the hubs), ``unit_lbist_scan_lb3`` (the next commit decided at each cycle offset 1 to 10 after an update), ``unit_engine`` (commits to a busy segment)
   * - LB4
     - The 40-chain companion has its unknown-value source in chain 35, which folds onto MISR bit 3 with chain 3. With one 32-bit mask field it cannot be masked, and the signature is unknown.
     - medium
     - Two mask fields, chains 0 to 31 and 32 to 63, the second present only above 32 chains.
     - ``chain_lbist_mask_hi`` (unknown source in chain 35 masked through MASK_HI, signature equal to the model), ``unit_lbist_mask``
   * - LB5
     - The chain length is written as 4,096 and START_SCAN is taken, but each pattern needs one commit of W + L + D bits, more than a commit can carry, so no pattern can be sent.
     - low
     - START_SCAN refuses fields with W + L + D above 4,096 (result LENGTH), and the companion reports a data commit whose shift count differs from W + L + D.
     - ``chain_lbist_refusals``, ``chain_scan_max_length``, ``chain_scan_short_commit``, ``unit_lbist_scan_length``
