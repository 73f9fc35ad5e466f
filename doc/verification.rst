Verification
============

Sobral-BISR is verified at three levels: unit testbenches for the hardest
units, a testbench of two link ports joined by wire models, and a chain of
three differently sized hubs behind a tester model. Every testbench is
module-based, self-checking and runs on fixed seeds with assertions on.
Expected values come from models written from the interface specification,
never from the design. The regression list
``dv/tests/cases/regression.list`` names every test with its file list, top
module, seed and plus-arguments, and ``make test`` runs it in both simulators
with the exceptions below.
``make coverage`` runs it again in the open simulator to measure line and
branch coverage and the cover points of this plan.

Every chain test (``chain_*``) is marked ``except=verilator`` in the list,
so ``make test`` runs the chain tests in the second simulator only and the
unit and link port tests in both. The reason is the time of the CI run. The
chain set takes about 1,700 s in the second simulator and took 1,654 s in the
coverage build of the open one when it held 79 tests, and ``make coverage``
already runs every chain test in the open simulator, the compressed scan
tests (``chain_scan_*``) among them, from a random initial state, with
assertions on, and fails on a failed test.

In the second simulator every chain test starts its three hubs from random
two-state values (``start=random`` in the list), while the testbench around
them starts from unknown values. Each entry takes its own start seed, drawn
from its name unless the list gives one (``start=random:SEED``). The
simulator takes one start seed per run, and each hub draws its own values
from it and its instance path, so the three hubs start differently. The
bring-up test and the tests that reset a hub after bring-up run a second
time from unknown values (``start=x``, entries ``chain_*_from_x``), to show
that reset sets every control state of the hub. These are ``link_train``,
``seq_reset``, ``seq_wrap``, ``reset_hub0`` to ``reset_hub2``,
``reset_busy_hub1``, ``reset_busy_hub2``, ``apb_first_cycle``,
``shift_reset_hub0`` to ``shift_reset_hub2``, ``shift_first_cycle``,
``shift_random_1`` to ``shift_random_3``, ``mem_reset_bist``,
``mem_first_cycle``, ``mem_reset_awake_hub0`` to ``mem_reset_awake_hub2`` and
``mem_reset_short_hub0`` to ``mem_reset_short_hub2``. Note that the random start mode is marked as a trial in
the simulator's release and is not compared with a four-state run by the
simulator itself (``tools/README.rst``). A test that fails from a random start
and passes from unknown values points at a state that reset leaves alone and
whose unknown value hid the fault in the four-state run.

The hub drives its pins low only from the first clock edge of reset on, and
a random start can make it drive a capture, shift or update at that edge.
The segment models are therefore cleared during bring-up once every hub holds
its pins low (``dv/README.rst``).

The random start costs no run time. Eight chain tests run side by side from
both starts took 113 s of wall time from unknown values and 107 s from random
values. In one run with two jobs on a shared eight-core machine, the 79 chain
tests took 795 s of summed test time, of which the 18 tests that also run
from unknown values took 169 s, so the chain set grows by about a fifth.
A later run of all 97 chain runs with three jobs took 839 s of summed test
time and 281 s of wall time, and every run passed.

Run time in the open simulator
------------------------------

The open simulator (Verilator 5.052 with ``--timing``) resumes every trigger
scheduler of the model in every evaluation of the active region, and it wakes
every process blocked in ``wait()`` at each of these evaluations. The chain
testbench had 357 triggers, 308 of them copies of the two indexed waits of the
memory request task (one pair for each inlined call), and about 60 processes
that stayed in ``wait()`` for the whole run: the per-test processes of the
shift and memory tests and the serving processes of the APB, model and memory
handshakes. In a profile of ``chain_ping`` stopped after 6,000 tester cycles
(``valgrind --tool=callgrind``), 57% of the instructions went to resuming
triggers and processes and 16% to evaluating the triggers, and each waiting
per-test process was resumed 114,667 times. The handshakes therefore loop on
an event control (``while (!req) @(req)``), and the memory requests wait on
the whole request vector, which leaves 45 triggers.

Most of the compile time went to one C++ function of 7.2 MB, the test
selection with every register test inlined. The register and noise tests now
run in processes of their own, as the shift and memory tests already did. Each
takes over the random state of the selecting process and draws the same
numbers as before. The second simulator gave the same output, end time and
packet counts before and after the change for ``chain_reg_read``,
``chain_reg_write``, ``chain_seq_retry``, ``chain_merge``,
``chain_apb_collide``, ``chain_reset_busy_hub1``, ``chain_reset_busy_hub2``,
``chain_noise_1``, ``chain_mem_boot_three``, ``chain_mem_off_rerun``,
``chain_shift_single_hub0`` and ``chain_shift_noise_1``.

Where several processes ask one serving process in the same time step, the
order in which they are served can differ from before. In the second
simulator a requester blocked in ``wait()`` could miss the end of its own
transfer when another requester took the serving process in the same time
step, and then returned one transfer later. The three ``chain_mem_random_*``
tests, whose three hubs share the serving processes, therefore take other
paths in both simulators. On its new path ``chain_mem_random_3`` sent a
write of ``RECORD`` meant to meet a run of hub 0 by packet, and the packet
waited at the tester behind the other hubs' packets until after memory-ready,
so the hub accepted a write that the model expected to be refused. A packet
access that must meet a run is therefore sent only while the run has at least
12,000 cycles to go, and APB is used after that. On hub 0 and hub 2 the run is
shorter than that, so their refused accesses during a run go by APB alone.

The figures below are from single runs on a machine shared with other builds.
The three test runs were made one after the other under the same load, the
two builds under different loads (load average 15 to 20 before and 8 to 13
after, on eight cores). The instruction counts do not depend on the load.

.. list-table::
   :header-rows: 1
   :widths: 30 17 17 36

   * - figure
     - before
     - after
     - measured with
   * - build of ``tb_chain``, wall (CPU)
     - 21 min 18 s (28 min 28 s)
     - 14 min 44 s (23 min 57 s)
     - ``JOBS=2 dv/sim/verilator.sh build dv/tb/tb_chain.f tb_chain DIR``
   * - generated C++, largest function
     - 61.6 MB, 7.2 MB
     - 59.8 MB, 5.6 MB (``test_shift_random``)
     - the same build
   * - ``chain_reg_read`` (554 us simulated)
     - 136.1 s
     - 30.2 s
     - ``dv/sim/verilator.sh run dv/tb/tb_chain.f tb_chain DIR 1 +test=reg_read``
   * - ``chain_ping`` (98 us simulated)
     - 25.9 s
     - 5.2 s
     - the same with ``+test=ping``
   * - ``chain_mem_boot_three`` (275 us simulated)
     - 50.4 s
     - 17.1 s
     - the same with ``+test=mem_boot_three``
   * - instructions of ``chain_ping`` to 6,000 tester cycles
     - 7.34 G
     - 2.18 G
     - ``valgrind --tool=callgrind`` on the run above with ``+watchdog=6000``
   * - chain tests in ``make coverage``
     - 23
     - 79
     - ``dv/tests/cases/regression.list``
   * - ``make coverage``, wall
     - not measured
     - 20 min 19 s for 154 tests (21 min 41 s with 73 chain tests)
     - ``make coverage JOBS=3``

The 79 chain tests take 1,654 s together in the coverage build, from 1.5 s
(``chain_mem_row_faults``) to 86 s (``chain_shift_noise_1``), where the 23 of
the earlier coverage set take 139 s. In the profile after the change, most
instructions go to the hubs, to the assertion controls that the open
simulator checks at every assertion, and to the local queues of the SRAM
models' clocked block (about 11%), which it builds and frees at every edge of
every instance.

The compressed scan tests (``dv/tb/tests_lbist_scan.svh``) were first left
out of the open simulator's build, because it had not finished after an hour
with them in it. The open simulator inlines every task into each of its
callers, and the scan steps call one another several levels deep, so each
scan test became one C++ coroutine of 1.3 to 3.7 MB and the file added 27 MB
to the generated C++. The steps that many tests call (field configuration,
bank load, data commit, read-back, one pattern, patterns on several
companions, the power cases, and the probes and trials of ``scan_lb3``) and
the logic BIST wrap-up now run in serving processes of their own
(``dv/tb/tests_lbist_serve.svh``). These are declared after every test
process, so that the test processes keep their seeds, and each step takes
over its caller's random state. The second simulator gave the same output
and end time before and after the change for ``chain_scan_random``,
``chain_scan_short_commit``, ``chain_lbist_fields``, ``chain_lbist_stop``,
``chain_lbist_power_off``, ``chain_reg_read`` and ``chain_noise_1``. In
``chain_scan_lb3`` and ``chain_scan_power_off`` a few notes print a tester
cycle count one higher, because the step ends in the time step of a tester
clock edge and the handshake moves the note past the count's update. Their
counts and end times are the same.

The builds below used the coverage build's options
(``VERILATOR_EXTRA="--coverage-line --coverage-user dv/cover/sbr_cover.sv"``)
and ran one after the other on the shared machine under a load average of 20
to 35 on eight cores. The build with the original scan file was stopped
after 7 min, once its C++ was generated, to free the machine for the build
after the change.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - figure
     - without the scan tests
     - with the original scan file
     - with the serving processes
     - measured with
   * - build of ``tb_chain``, wall (CPU)
     - 44 min 51 s (41 min 12 s)
     - stopped after 7 min
     - 43 min 34 s (40 min 59 s)
     - ``JOBS=3 dv/sim/verilator.sh build dv/tb/tb_chain.f tb_chain DIR``
   * - generated C++, largest scan test
     - 89.4 MB, none
     - 116.4 MB, 3.7 MB (``scan_lb3``)
     - 84.0 MB, 0.45 MB
     - the same build
   * - peak memory
     - 1.64 GB
     - not measured
     - 1.62 GB
     - the same build

On that build, under the same load and with two jobs, the eleven compressed
scan tests took 3,063 s of summed test time, from 42 s (``chain_scan_boot``)
to 738 s (``chain_scan_lb3_hub2``), each run as ``dv/coverage_report.py``
runs it, and every one passed. In the second simulator they took 1,461 s
(``python3 dv/run_tests.py --jobs 2`` with the eleven entries).

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - testbench
     - design under test
     - stimulus and checks
   * - ``tb_sbr_link_rx``
     - ``sbr_link_rx`` with its synchronizer, Manchester decoder and CRC-16
     - Own line encoder at the nominal rate and at -2% and +2%. A receiver
       model predicts every push, abort, token return, symbol event, framing
       error, CRC error and stomped packet. Directed cases for lock and loss of lock, symbols
       inside flits, violations and parity errors, length above 8, symbols
       after the trailer, stray bits and a full buffer, then a sweep of
       half-bit flips and random noise. Symbols, packets and noise are run
       again at -2% and +2% with every edge delayed by a random part of one
       sender cycle, the jitter the specification allows.
       ``unit_link_rx_reset`` resets the receiver for one edge 64 times, each
       at a random point of a packet on the line. In the first cycle after
       reset it must be unlocked with no bit write, push, abort, token return
       or framing error, and a clean packet sent after three IDLE symbols must
       be delivered.
   * - ``tb_rx_fifo``
     - ``sbr_rx_fifo``
     - Cycle model of the buffer, with every flit written bit by bit into its
       slot before the push. Fill and retag while full, an abort in the cycle
       the last entry leaves (pending bad end), an abort together with a push,
       then random traffic with legal aborts and flits cut short.
       ``unit_rx_fifo_reset_1`` to ``_3`` reset the buffer for one, two or
       three edges three times: while it holds entries, is read and takes a
       push, then with the pending bad end set and a flit half written, then
       full with its head stalled. From the second reset edge it must show no
       entry, and the first cycle after reset reads the empty buffer and
       starts a new header. ``unit_rx_fifo_reset_edge_1`` to ``_3`` run the
       same test with the reset changed at the rising edge.
   * - ``tb_credit``
     - ``sbr_credit``
     - Cycle model of the receiver and sender halves. Training, token
       saturation, resync with flits after the marker and a stale RACK, retry
       with the id toggled, RACK ahead of owed tokens, XOFF lease and XON,
       credit starvation, loss of lock, then random stimulus as the link layer
       produces it. ``unit_credit_reset_1`` to ``_3`` reset the unit for one,
       two or three edges with credits spent, a token arriving, a resync
       outstanding, a RACK being sent, XOFF pending and the far sender
       stopped. From the second reset edge the side must be down with no
       credits and no insert offered. A marker taken in the first cycle after
       reset must be answered with RACK(0, 2), and training must then start
       again from id 1. ``unit_credit_reset_edge_1`` to ``_3`` run the same
       test with the reset changed at the rising edge.
       ``unit_credit_reset_rack_1`` gives a RACK at a one-cycle reset edge
       and in the first cycle after reset while a resync is outstanding, once
       with the current id and once with the stale id. The side must stay
       DOWN with no credits, and training must bring it up again.
   * - ``tb_link_port_smoke``
     - two ``sbr_link_port`` with clocks 2% apart
     - Training, packets both ways with stomped and aborted ones, stalled
       sources and slow receivers, a stop request held past several lease
       renewals.
   * - ``tb_router``
     - ``sbr_router`` and ``sbr_resp_arb``
     - Stream sources and sinks with a router model and a per-source merge
       model. Steady traffic, heavy backpressure with retags and a flapping
       downstream port, full rate, a downstream port mostly DOWN, and resets
       under traffic of two to five cycles. ``unit_router_reset_1`` to ``_3``
       reset both units 40 times, for one, two or three edges, while they
       forward and merge at full rate and then under backpressure. Every
       source offers its next flit from the last reset edge, so that it can
       be taken at the first edge after reset, and the models are cleared at
       every reset edge. No stream may transfer and no output may be valid
       from the second reset edge on.
   * - ``tb_engine``
     - ``sbr_iae_cmd``, ``sbr_iae_resp``, ``sbr_stage``, ``sbr_iae_shift``,
       ``sbr_regs``, ``sbr_apb``
     - Register map model from the specification and an engine model of the
       sequence rule. Retries and the response cache, sequence errors, the
       wrap after 255 and a reset at 255, lengths, opcodes, addresses,
       NO_ROUTE, every status bit, the start pulse, resets in mid-packet, and
       a packet and an APB transfer in the first cycle after reset. The shift
       commands with every response code, loads held behind a stalled
       response path, the design review cases DR2 to DR4, R1, R2 and L1,
       resets inside a load, a copy and a commit, and bad packets of every
       command, lone, cut after the header or in the payload and stomped,
       against loaded and captured banks and a commit that ends or is stopped
       during them. Commits to a segment whose busy input is high, in the
       order of the commit checks and with retries across the busy bit, a bit
       that rises under a running commit or changes in every cycle, and a
       stand-in segment controller that holds its bit high after each update.
       ``unit_engine_reset_short`` resets the units for 1, 2 and 3 cycles
       while a register write is decoded, a PING answer is held by the link
       after its first word, a good load is copied into its chunk, a commit
       shifts and an APB read completes in its access phase. In the first
       cycle after each reset a packet and an APB transfer start, the
       sequence state is 0 with no replay, and the cut write, load and
       commit leave no trace. ``sva_engine_reset_short`` runs it with the
       checkers bound in. ``unit_engine_reset_edge_1`` and ``_4``, and
       ``sva_engine_reset_edge_1`` and ``_4`` with the checkers, run the same
       test with resets of one or of four cycles driven at the clock edge.
       ``unit_engine_reset_edges`` and ``sva_engine_reset_edges`` give 70
       one-edge resets at the clock edge, each placed by a sweep of offsets
       from a stalled or accepted command flit or from an APB setup phase.
       The last reset edge then
       meets a stalled command flit, a response request or a link flit held
       by backpressure, the end of a good packet, a chunk read of the
       response builder and the push of its answer, the start of a commit
       and its staging reads, and an APB access phase that the master holds
       through the reset, alone and against a packet. A read of ID must
       answer OK after each reset, the APB read must return MARCH_LEN, and
       the test fails if any of these cases is not met at a reset edge.
   * - ``tb_shift``
     - ``sbr_stage`` and ``sbr_iae_shift``
     - Own segment models and an independent model of the bank bits. Commit
       lengths 1, 31, 32, 33, 255, 256, 257, 4,095 and 4,096 with and
       without capture in both banks, stops before, during and at the end of
       the shift, back-to-back commits with command and response traffic on
       the other bank, resets in mid-shift and a start in the first cycle
       after reset. ``unit_shift_reset_short`` and ``sva_shift_reset_short``
       cut a 4,096-bit commit at shift 0, 700 and 4,095 with resets of 1, 2
       and 3 cycles. The segment must hold the bits of the shifts before the
       reset, with or without the shift pending at the first reset edge, and
       must not be updated. A commit of the other bank and a staging write of
       the cut bank start in the first cycle after each reset.
       ``unit_shift_reset_edge_1`` and ``_4`` and their ``sva_shift_*``
       counterparts run the test with resets of one or of four cycles driven
       at the clock edge, at the same shifts. ``unit_shift_reset_edges`` and
       ``sva_shift_reset_edges`` give one-edge resets at the clock edge with
       a start offered at the reset edge in each bank, which must have no
       effect, and at the select cycle and shifts 1 to 39 of a commit, which
       covers its staging reads of the first two words. Every bank and
       segment is checked afterwards, and the test fails unless a start and
       a staging request each met a reset edge.
   * - ``tb_bist``
     - ``sbr_bist``
     - SRAM models behind the test bus contract with stuck-at, transition and
       coupling faults, and a march model that predicts every operation seen
       by each instance and every fail report. March C- over 1, 2 and 8
       instances against the cycle bound, both backgrounds, custom and random
       programs, instances of different sizes, drops in mid-element, stops,
       resets in mid-pass. One build at ``ADDR_W`` = 9 keeps the default
       instance size and is marched over its first and last word.
       ``unit_bist_reset_short`` resets the engine for 1, 2 and 3 cycles in
       mid-element and just after a fail report, and starts a whole March C-
       pass in the first cycle after each reset.
   * - ``tb_memctl``
     - ``sbr_repair`` and ``sbr_seq``
     - A march stand-in that reports chosen fails, a repair chain model that
       can be broken, and an expected-state model. Boots with repairs and
       unrepairable instances, chain check failures in each chain operation,
       valid and invalid reloads, watchdog expiry (in a reload, every
       instance ends UNREPAIRABLE with its timeout flag before the reload's
       update pulse), power-off in every
       sequencer state, the start bit, resets in mid-run. Sweeps place the
       watchdog expiry and the power-off request a few cycles around the end
       of a failing repair chain and around the record write.
       ``unit_memctl_reset_short`` and ``sva_memctl_reset_short`` reset both
       units for 1, 2 and 3 cycles with the wake acknowledged and memory
       ready high, in the first pass and in a repair chain shift, while the
       wake request and the supply stay high. The status and every live
       state must read their reset values in the first cycle after reset,
       and a whole BIST boot must follow. ``unit_memctl_reset_edge_1``,
       ``_2`` and ``_4`` and their ``sva_memctl_*`` counterparts run the test
       with resets of one, two or four cycles driven at the clock edge.
       ``unit_memctl_reset_power`` and ``sva_memctl_reset_power`` give a
       one-cycle reset at the edge 1 to 4 cycles after the wake request or
       the supply falls, in the first pass and with memory ready, so that one
       reset edge meets the request as it leaves the synchronizer. The hub
       must then stay idle with the request low, and the next wake must boot
       whole. ``unit_memctl_reset_expiry`` and ``sva_memctl_reset_expiry``
       measure the watchdog expiry of a first pass at exponent 7 and then
       place a one-cycle reset at the edge on the expiry and on the edge
       either side of it. A whole boot at the reset exponent must follow.
       ``unit_memctl_power_apart`` and ``sva_memctl_power_apart`` drop the
       wake request and the supply one cycle apart at the sequencer's
       inputs, in both orders. A third pattern lets the request fall, rise
       as the supply falls, and fall again, which holds the stop for three
       cycles. Each pattern is given in the chain clear, first pass, repair
       chain, re-run and reload phases and with memory ready, and a whole
       boot must follow. ``unit_memctl_power_random_1`` to ``_3`` and their
       ``sva_memctl_*`` counterparts change both inputs at random times,
       with 0 to 4 cycles between changes, across boots, runs and memory
       ready, and end each round with a checked boot. In both tests a
       monitor applies the rules of "Boot and power sequencing" in the
       interface specification at the synchronizer inputs to every fall,
       also when the power returns within the bound.
   * - ``tb_regs``
     - ``sbr_regs``
     - Reset values and refusal rules of the register map, a packet access
       colliding with APB, row field masking, the start pulse, and an
       interrupt set meeting its clear. ``unit_memctl_regs_reset`` and
       ``unit_memctl_regs_reset_edge`` reset the register file for 1, 2 and
       3 cycles with ``BOOT_CTRL`` and ``MARCH_LEN`` away from their reset
       values. At the last reset edge there is no access, a packet write, an
       APB write, or both at once, each dropped at that edge as by a master
       reset with the hub, and none may be answered. An APB write that is held from the
       first reset edge on, as by a master outside the hub, must be answered
       after the release and take effect. The registers must read their
       reset values otherwise. The ``sva_memctl_regs*`` entries run the same
       tests with the register file's formal properties bound in.
   * - ``tb_sbr_tester``
     - the tester model against two link ports
     - Self-test of the tester model: every outcome both ways, lost and
       ignored tokens, lost RACK and marker, a held buffer, stop and lease,
       a forged token, a dropped wire and noise.
   * - ``tb_sbr_link_port``
     - two ``sbr_link_port`` joined by ``sbr_wire``
     - Line monitors parse every symbol and flit on both wires, a scoreboard
       checks the receive streams and a credit sum is checked at quiet points.
       The tests are listed below.
   * - ``tb_lbist_model``
     - ``sbr_domain`` and ``sbr_lbist_model_pkg``, no RTL
     - Self-test of the domain model against the reference model's own
       domain, cycle by cycle, with the inputs changed by nonblocking
       assignments on the clock edge as the companion's flip-flops change
       them. Random loads at every rate and capture windows of every shape,
       the two-cycle path at intervals 1, 2 and 4, each fault kind by hand
       and on a drawn table, the reset rule and the counters. A logic BIST
       run and compressed patterns planned by the reference model are
       replayed into the domain, and the signature, the chain inputs and the
       bank bits are recomputed from the domain's own chain outputs. The
       control register, and the pins and generator around a STOP, an EXIT
       and a power abort, are checked against values worked out from the
       specification.
   * - ``tb_lbist``
     - ``sbr_lbist`` at 1, 32, 40 and 64 chains, with ``sbr_domain`` on its
       chains
     - A driver steps both segments as the hub's commit engine does, one
       step per cycle, and starts a data commit only when the busy bit it
       samples in the decision cycle is low. The pins are predicted in every
       cycle from the specification's formulas, and a scoreboard recomputes
       the chain inputs, the data segment's bit and the MISR from the
       domain's own chain outputs. The control register is predicted from
       the specification. The pins of every cycle, captures, results,
       signatures, bank bits and loaded cells are also checked against
       ``sbr_lbist_model_pkg``. The tests are listed below.
   * - ``tb_chain``
     - three ``sbr_top`` hubs (HUB_ID 1, 2, 3)
     - Tester model, wire models, APB master per hub, segment models, SRAM
       models with the repair chain, a power controller model per hub, and the
       reference models ``sbr_model_pkg`` and ``sbr_mem_model_pkg``. The
       testbench is described in ``dv/README.rst`` and its tests are listed
       below.

Most unit testbenches change ``rst_n`` at a falling clock edge, and
``tb_lbist`` 0.5 ns after a rising edge. With
``+reset_at_edge`` (``tb_engine``, ``tb_shift``, ``tb_memctl``, ``tb_regs``,
``tb_rx_fifo``, ``tb_credit`` and ``tb_lbist``), and always in ``tb_bist``, ``tb_router`` and
the reset tests of the link port and the link receiver, the reset is asserted
and released by a nonblocking assignment at a rising edge, as a reset
synchronizer flop does. The units sample the same value of ``rst_n`` at every
edge either way. At the last reset edge the design and the sampled values of
every property see the reset low, while a ``disable iff`` evaluated in the same
time step can already see it high, so a property attempt can start there.
``+reset_cycles=N`` limits the short reset tests of ``tb_engine``, ``tb_shift``,
``tb_memctl`` and ``tb_regs`` to resets of N cycles. Only the second simulator starts such
an attempt, so only its runs of these entries show a property that does not
hold at the reset edge.

Reference model
---------------

The chain testbench predicts every answer with ``sbr_model_pkg``
(``dv/model/sbr_model.sv``). It holds per hub the identity and parameters,
the register file with reset values and access types, the link counters a
test caused, the sequence state with the cached answer, and the staging
banks. It routes a packet to the hub that consumes it and returns the exact
answer, header and payload, to a good command. The unit testbenches carry
their own cycle or transaction models, described with each testbench above.

Domain model and logic BIST reference model
-------------------------------------------

The domain model ``sbr_domain`` (``dv/bfm/sbr_domain.sv``) is placed beside
each logic BIST companion. Its chains, functional table, two-cycle path and
faults are described by one ``sbr_domain_cfg`` object of the package
``sbr_domain_pkg``, which a test gives to the module and to the reference
model alike. The table is drawn from a seed by ``draw_table``, with a function
of one to three source cells anywhere in the domain for every cell (buffer,
inversion, AND, OR or XOR), and one of its paths made the two-cycle path. Cell
q of chain c is counted from the scan input, so cell 0 takes the chain input
and the last cell drives the chain output. The scan cells are clocked through
a latch-based clock gate whose gated clock is a continuous assignment, so its
edge comes before the nonblocking updates of the companion's flip-flops on
the same hub edge. The flip-flops start from random values.

Edge t is the rising edge of ``i_clk`` that ends hub cycle t, and s(y, t) is
the value of cell y after it. At every edge the functional value of cell y
is F(y, t) = f_y(s(x_1, t - d_1), ..., s(x_k, t - d_k)), where d is 2 on the
two-cycle path and 1 on every other path, so a source that changed at edge
t0 is seen at edge t0 + d and later, and the previous value is seen before.
The value a cell captures is F(y, t), except under a fault of the cell:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - fault
     - captured value
   * - stuck-at 0, stuck-at 1
     - 0, 1
   * - slow to rise, e extra edges (1 to 4)
     - the AND of F(y, t - i) for i from 0 to e
   * - slow to fall, e extra edges
     - the OR of F(y, t - i) for i from 0 to e
   * - unknown source
     - X in a four-state simulator, a random bit in a two-state one

An edge is a gated edge when ``i_clk_en`` is high in its cycle. At a gated
edge with ``i_scan_en`` high every chain shifts, and with it low every cell
takes its captured value. Faults act on the functional capture only. The
history behind F counts every hub edge, gated or not.

The model keeps the reset rule of the domain. A fall of ``i_test_mode`` seen
at an edge sets ``held_reset``, and a rise of ``i_wake`` clears it. A fall and
a rise at the same edge leave it set. The held reset acts as an asynchronous
reset, so every cell is 0 after any edge at which ``held_reset`` was set
before or after the edge, a gated shift edge included. The model counts what
a test checks:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - counter
     - counts
   * - ``shift_count``
     - gated edges with ``i_scan_en`` high
   * - ``capture_count``
     - gated edges with ``i_scan_en`` low
   * - ``scan_en_changes_clocked``
     - cycles with ``i_clk_en`` high in which ``i_scan_en`` differs from the
       cycle before
   * - ``clk_en_outside_test``
     - cycles with ``i_clk_en`` high and ``i_test_mode`` low
   * - ``shifts_in_reset``
     - gated edges with ``i_scan_en`` high while ``held_reset`` is set

The reference model ``sbr_lbist_model_pkg`` (``dv/model/sbr_lbist_model.sv``)
is written from the specification. It holds the generator and MISR steps,
the phase shifter table typed from the specification, the fold of chains 32
to 63 and the masks. Its class ``lbm_domain`` follows the rules above apart
from the module, and tracks which cells are unknown, because the open
simulator has two states only. Cells are unknown until they are loaded, and
an unknown source makes its capture unknown. Its class ``lbm_lbist`` steps
the companion cycle by cycle: the control register with its refusals and read
field, the logic BIST schedule with the capture windows, and the data
segment. A test places ops, data commits, power changes and resets at hub
cycles, and reads back the capture word of any cycle, the signature with its
unknown bits, the run time and the cycles of every shift and pulse, the bank
bits of a data commit with their unknown bits, and the cells after a commit's
chain shifts and after its window. With ``start_trace`` the model keeps the
companion's outputs of every cycle for a testbench to compare or replay.

Where the specification leaves a choice, the model makes these:

- A data commit without capture leaves G as it is, and its shift count
  starts again from zero.
- PATTERN_COUNT holds the new count from cycle r + 1 of a window, as the
  specification says.
- The MISR step of a chain shift in cycle c is seen from cycle c + 2.
- A data capture in the cycle of a power abort still clears G. A data
  commit's update in that cycle still checks the shift count and may set the
  length error flag, but starts no window. A data shift in that cycle is not
  counted in STATUS, because it is not taken.

A test tells the model of a power change with ``power_input(awake, cycle)``,
where cycle is the one in which the power input changes at the synchronizer,
away from its edges, and awake is the state of both inputs after it. The
synchronized value holds from cycle + 2. A fall while test mode is high aborts
in that cycle a, as the specification states, and the return value is a.
``set_awake(awake, cycle)`` serves a testbench that sees the abort at the
pins. It sets the synchronized value from that cycle and aborts in the cycle
before it, so test mode is low from the given cycle. In the cycle of a STOP,
an EXIT or an abort the model takes neither a generator step nor a data
shift. A data commit that a power abort cuts short has no update pulse, and
``data_commit`` takes it with ``updated`` 0, its capture and shifts placed as
they came.

Logic BIST companion tests
--------------------------

The companion testbench ``dv/unit/lbist/tb_lbist.sv`` is built once per size,
with the tops ``tb_lbist_1``, ``tb_lbist_32``, ``tb_lbist_40`` and
``tb_lbist_64``. Its entries start the companion from random values
(``start=random module=sbr_lbist``). Every cycle is checked against the
prediction: ``o_test_mode``, ``o_scan_en``, ``o_clk_en`` and ``o_dat_busy``,
every output low and ``o_dat_busy`` high from the first reset edge,
``o_chain_si`` equal to the phase shifter of the generator of the cycle
before in test mode and low outside it, ``o_dat_tdo`` equal to the compacted
chain outputs of two cycles before, and ``o_scan_en`` steady in every cycle
with ``o_clk_en`` high. The same pins are compared with the reference model
in every cycle. At the first pulse of every window the domain's cells are
compared with the chain inputs of the load.

STOP, EXIT and a power abort are predicted at their exact cycle. A power
input is driven low 3 ns after a rising edge, in cycle f, so the abort acts
in cycle a = f + 2 and the outputs toward the domain are low from a + 1. In
cycle a itself the pins keep the prediction of the run, and no generator step
requested in a and no data shift in a is taken. An update of the data
segment in cycle a sets no length error and starts no window. A WRITE or a
start is kept four cycles away from a change of the power inputs, because the
testbench does not place an op inside that margin, except where a test puts
its update in cycle a on purpose and expects BUSY. The generator, the
signature, PATTERN_COUNT, the shift count and every control capture stay
checked after a halt. The generator shows on ``o_chain_si`` in STOPPED, and
after an EXIT or an abort the tests enter compressed mode, which keeps G, to
show it.

A reset is given as the number of rising edges with ``i_rst_n`` low. The
hub's commit engine is reset at the first of them, so a commit under way
drives nothing from that edge on, and a new commit may take its first step in
the first cycle after the last one.

The testbench changes ``i_rst_n`` 0.5 ns after a rising edge, or at the edge
with ``+reset_at_edge`` as described under `Testbenches`_.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - checks
   * - ``unit_lbist_reset_values``
     - every field after reset, before and after the domain wakes, with
       MASK_HI absent at 32 chains and below
   * - ``unit_lbist_fields``
     - every field at its limits and one past, mask bits of missing chains,
       and writes to read-only and absent fields, each read back with its
       result
   * - ``unit_lbist_ops``
     - every op in every state, with the op's update placed in a shift group
       or a window where the state needs it. BUSY ahead of RANGE and LENGTH,
       NO_POWER ahead of both, no LENGTH check for START_BIST, BAD_OP, and a
       refused op leaving the running signature alone
   * - ``unit_lbist_bist_signature``
     - eight runs covering N 1 to 4, I and R 1, 2, 4 and 8 and S 0 to 7, with
       every shift, pulse and edge of ``o_scan_en`` at the cycles of the
       formulas, the status captured in the cycle before DONE or in the first
       DONE cycle, and the signature and cells against the model
   * - ``unit_lbist_bist_rates``
     - one run at each shift rate, all with the same signature
   * - ``unit_lbist_window``
     - eight window shapes cycle by cycle, with the state and PATTERN_COUNT
       captured in cycles a - 1, a, r and r + 1
   * - ``unit_lbist_mask``
     - an unknown source that feeds no other cell, in chain 35 (the last
       chain at 32 chains and below), masked in a run and in compressed scan,
       its MISR partner masked as well, and a run without masks that folds
       chains 32 and up
   * - ``unit_lbist_scan``
     - warm-up 0, 1, 17, 32, 128, 254 and 255 with chain lengths 1 to 100,
       four patterns and an unload each, one pattern without capture, a
       status capture inside every window, and the bank bits and loads
       against the model
   * - ``unit_lbist_scan_length``
     - LENGTH at W + L + D = 4,097 and START_SCAN taken at 4,096, with W 255
       and 0 and full-length patterns (one chain of 4,092 cells at one chain),
       then commits one bit short and one bit long with the flag and the
       STATUS count
   * - ``unit_lbist_scan_busy``
     - data commits driven against a high busy bit in IDLE, BIST, DONE and
       STOPPED and inside a window, each without effect
   * - ``unit_lbist_scan_lb3``
     - the next commit decided at each offset 1 to 10 after an update, in
       three window shapes, refused or run whole
   * - ``unit_lbist_stop``
     - STOP on a shift, between shifts (with a generator step requested in
       the op's cycle) and in each part of a window, EXIT in a shift group,
       with a step requested in its cycle, and in a window, and a commit
       without capture continuing the generator after DONE and after a STOP
   * - ``unit_lbist_power``
     - each power input alone falling in every state, in BIST with a step
       requested in cycle a or a chain shift in it, in SCAN with a data shift
       in it, the other input in ABORTED, starts and writes refused while
       the domain is not awake, and the generator and signature afterwards
   * - ``unit_lbist_reset_run``
     - a reset in BIST, WINDOW, DONE, STOPPED and inside a data commit, a
       control commit whose capture or first shift is in the first cycle
       after reset, the fields afterwards, the domain held in reset, and a
       whole run after it
   * - ``unit_lbist_reset_first``
     - an update alone in the first cycle after reset, after a reset in IDLE
       and after one that cut a control commit holding WRITE in the shift
       register, in IDLE and in mid-run, each followed by reads of SEED,
       STATUS and PATTERNS. A capture, and a WRITE whose first shift is in
       that cycle, after a reset in IDLE, in a window and after a cut commit
   * - ``unit_lbist_reset_data``
     - a data commit driven on through a reset in mid-shift, and data commits
       with and without capture from the first cycle after a reset in IDLE
       and after a reset that cut a data commit, each ignored. STATUS and G
       in compressed mode afterwards show that no shift was taken
   * - ``unit_lbist_reset_short_1`` to ``_3``
     - resets of one, two and three edges (``+reset_edges=``) in IDLE, in
       the capture, a shift and the update of a control commit, with the
       update a WRITE or a START_BIST, in the first cycle of test mode after
       START_BIST and START_SCAN, in the capture, a shift and the update of a
       data commit, at the first pulse of a compressed window and between
       windows, in a run (a first-load shift, a cycle with a generator step
       requested, an unloading shift and a cycle between two of them, the
       settle, a pulse and the last cycle of a window, the last chain shift
       and the cycle after it), in DONE, STOPPED and ABORTED, and in cycle a
       of a power abort. An op whose update falls on a reset edge must not be
       taken. The first cycle after each reset holds an update alone, the
       first shift of a WRITE, or a capture followed by that WRITE, and every
       field is then read back.
       ``sva_lbist_reset_short_1`` runs the resets of one edge with the
       checker ``fv_lbist_sva`` bound in
   * - ``unit_lbist_reset_edge_1``, ``_3``
     - the resets of ``unit_lbist_reset_short_1`` and ``_3``, with the same
       seeds, asserted and released at the rising edge
       (``+reset_at_edge``). Every check of those tests applies, and no
       assertion may fail at the first edge after a reset.
       ``sva_lbist_reset_edge_1`` runs the resets of one edge with the
       checker bound in
   * - ``unit_lbist_reset_refused_1``, ``_edge_1``
     - resets of one edge, released 0.5 ns after the edge and at the edge,
       whose edge is the update of a WRITE, START_BIST or START_SCAN that
       would be refused. Each op meets a run and SCAN (BUSY), and the domain
       asleep with either power input low (NO_POWER). Further resets fall on
       the update of a NOP naming each field but SEED, the unassigned fields
       included. The op must not be taken, every field is read back after
       each reset as in ``unit_lbist_reset_short_1``, and a whole run follows
   * - ``unit_lbist_random_1`` to ``_3``
     - 200 random actions each: writes of any field and value, starts, STOP,
       EXIT, NOP and unassigned ops at random cycles, patterns of random
       length with and without capture, data commits against a high busy bit,
       a fall of either power input, and resets followed in their first
       cycle by nothing, a WRITE, an update alone or a data commit
   * - ``unit_lbist_c1_*``, ``unit_lbist_c32_mask``, ``unit_lbist_c40_*``,
       ``unit_lbist_c64_*``
     - the tests of their names at the other sizes
   * - ``unit_lbist_cover_stop``
     - STOP with its update in each phase of a run: a load cycle with a
       generator step and one without, the drain before a window and before
       DONE, settle, pulse, recover, the last window cycle r and the cycle
       before DONE, each followed by the status and the signature against
       the model
   * - ``unit_lbist_cover_power``
     - a fall of one power input placed so that the abort acts in each of
       those phases, and in compressed mode between commits, in the cycle
       after a data commit's update and in its window. The fall is driven in
       cycle a - 2 and the model is told of it before any data commit is
       planned across it. The test checks the pins toward the domain in cycle
       a against the prediction and low from cycle a + 1 to a + 4
   * - ``unit_lbist_cover_scan_abort``
     - a power abort in the first, a middle and the last shift of a data
       commit, and in the update of a commit one shift too long. STATUS must
       count the shifts taken before cycle a, and the update in cycle a sets
       no length error and starts no window
   * - ``unit_lbist_cover_order``
     - a WRITE, a START_BIST and a START_SCAN with their update in cycle a of
       a power abort, in BIST, WINDOW and SCAN, each expected BUSY. These
       three updates are exempt from the testbench's check that keeps
       control updates away from a change of the power inputs, and the model
       predicts them
   * - ``unit_lbist_power_apart``
     - the two power inputs falling one cycle apart in either order, with
       cycle a of the first fall on a generator step, a chain shift and a
       capture pulse of a run, on a data shift and a capture pulse in
       compressed scan, and in IDLE with the domain awake. The same places
       see the first input rise again as the other falls and then fall once
       more, and a step, a pulse and a data shift see a single-cycle fall of
       either input. The pins in cycle a must follow the prediction, every
       output toward the domain must be low from a + 1 to a + 4, and the
       results and status must read back as predicted. Starts and writes
       are refused until power returns, and a whole run follows each case.
       ``sva_lbist_power_apart`` runs the test with the checker
       ``fv_lbist_sva`` bound in

In the data segment tests the testbench drives commits that the hub would
refuse, against a high busy bit, to show that the companion ignores them.
That the hub answers BUSY to a commit naming a segment whose ``i_seg_busy``
bit is high when it decides is shown by ``unit_engine`` (its segment busy
part).

Link port tests
---------------

Each test runs with a clock offset of -2%, 0 or +2% between the two ports,
set with ``+offset=`` or, where the list gives none, chosen by the seed.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - checks
   * - ``link_train``
     - both ports train from reset with a marker and a RACK each and hold
       four credits
   * - ``link_random_slow``, ``_same``, ``_fast``
     - random clean traffic both ways with gaps and random receive
       backpressure, every packet delivered once and in order with its
       outcome
   * - ``link_random_jitter``
     - the same with jitter on both wires
   * - ``link_resync16``
     - exactly one marker after every 16th packet, and four credits at rest
   * - ``link_frame_flit``, ``_symbol``, ``_length``
     - a violation inside a payload flit, a code error inside a flit and a
       header length of 9, each giving a framing error, an RREQ from the
       receiver and a resync from both senders with lock kept
   * - ``link_token_pre``, ``_mid``, ``_mid_slow``, ``_post``
     - a TOKEN lost before the marker, across it and right after the RACK,
       with the credits restored by the next resync. The mid case checks that
       the lost TOKEN left before the RACK and arrived after the marker.
   * - ``link_down_held``
     - the receive wire cut while the sender holds a payload flit and four
       TOKENs go into it, so the flit on the wire finishes past one flit time
       before the held flits are discarded
   * - ``link_lost_marker``, ``link_lost_rack``
     - the marker or the RACK replaced by IDLE, followed by a new marker with
       the other id after the time-out
   * - ``link_stale_rack``
     - a RACK with the other id, and a stale RACK during the retry, both
       ignored
   * - ``link_xoff_boundary``
     - XOFF while a packet is on the wire, after which the packet ends
       without ABORT and no START follows until XON
   * - ``link_xon_lost``
     - a lost XON, with the lease running out 1,024 cycles after the last
       XOFF
   * - ``link_forged_token``
     - a forged TOKEN that saturates at rest and overfills a held buffer, a
       framing error that the resync recovers
   * - ``link_lock_loss``
     - a wire cut past the lock time-out, giving DOWN, an ABORT of the open
       packet and training again
   * - ``link_reset_a``, ``_b``, ``_short_a``, ``_short_b``
     - a reset of one end in mid-traffic, long and short, with a flit offered
       in the first cycle after reset
   * - ``link_reset_one_a``, ``_one_b``, ``_two``, ``_three``
     - the same reset of port A or B, held low at one, two or three clock
       edges while the port sends a packet. In the first cycle after reset
       the port must show the receive side unlocked, the send side DOWN with
       no credits, cleared counters, a low wire and no received flit, and it
       must take the offered flit at the first edge after reset
   * - ``link_reset_pulses_a``, ``_b``
     - 64 resets of one clock edge of port A or B, the first while it sends
       a packet. The gap after each reset is one cycle longer than the last,
       so the reset edges fall at every cycle of a symbol. The port must show
       its reset state in the first cycle after each reset and train again
       afterwards, with every assertion of the port on. The checks for a data
       bit outside a packet and for two markers with the same id are off on
       that wire while the resets run, because a reset cuts the symbol on
       the wire.
   * - ``link_noise_1`` to ``_3``
     - half-bit flips at 1e-4 with random traffic, then 16 clean packets, with
       no corrupted packet delivered good and the credits back at rest
   * - ``link_perf_fast``, ``_slow``
     - back-to-back packets, the link busy at least 95% of the time after the
       first flit lands and the credit round trip under 512 cycles
   * - ``link_model_c1`` to ``_c3``
     - the counterexamples of the protocol models (a marker given up on DOWN
       and its late RACK, a slot read in the cycles around the marker decode,
       and a RACK held back until a flit sent after the marker has arrived)

Link checker tests
------------------

The ``sva_link_*`` entries run link testbenches again with the CRC checkers of the link receiver and transmitter bound in, as described in Formal checks. A failed checker assertion fails the test.

The entries ``sva_rx_fifo_reset_1`` to ``_3``, ``sva_credit_reset_1`` to
``_3`` and ``sva_router_reset_1`` to ``_3`` run the unit reset tests of the
same names again with the formal properties of the buffer, the credit unit,
and the router and merge bound in, so that those properties also see resets
of one, two and three cycles. ``sva_rx_fifo_reset_edge_1`` to ``_3`` and
``sva_credit_reset_edge_1`` to ``_3`` do the same for the entries with the
reset changed at the rising edge, and ``sva_credit_reset_rack_1`` and ``_2``
run ``unit_credit_reset_rack`` with the RACK at every edge of a reset of one
and of two cycles.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - test
     - testbench and its test
     - checkers
   * - ``sva_link_rx``
     - ``tb_sbr_link_rx``, ``link_rx``
     - ``fv_link_rx_sva``
   * - ``sva_link_rx_reset``
     - ``tb_sbr_link_rx``, ``link_rx_reset``
     - the same
   * - ``sva_link_port_smoke``
     - ``tb_link_port_smoke``
     - ``fv_link_rx_sva`` and ``fv_link_tx_sva`` in both ports
   * - ``sva_link_random``
     - ``tb_sbr_link_port``, ``link_random_same``
     - the same
   * - ``sva_link_noise``
     - ``tb_sbr_link_port``, ``link_noise_1``
     - the same
   * - ``sva_link_reset_one_a``, ``_one_b``, ``_two``, ``_three``
     - ``tb_sbr_link_port``, the link port test of the same name
     - the same

Chain tests
-----------

In the ``lbist_*`` and ``scan_*`` tests the pins of each companion are
compared in every cycle with ``sbr_lbist_model_pkg``, also during data
commits and capture windows and after a STOP, an EXIT or a power abort. The
testbench notes the cycle f in which the power controller model drives
``i_pwr_good`` or ``i_wake_req`` low, which is always more than a tenth of a
period from a hub edge, and hands f to the model. By the specification the
abort acts in cycle f + 2, so test mode must still be high in that cycle and
every output toward the domain low from cycle f + 3. A data commit that the
abort cuts short goes to the model with the shifts it had, so G, the
signature, the shift count and STATUS after the abort are the model's.

A hub's ``i_rst_n`` changes 0.1 ns after a rising edge of the hub's clock.
With ``+reset_at_edge`` it changes instead by a nonblocking assignment at the
rising edge, in the bring-up and in every later reset, as described under
`Testbenches`_. The hubs and the models sample the old value at that edge,
so they see the same reset cycles either way. The ``*_at_edge`` entries run a
test with the plusarg and with the start seed of its entry without it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - checks
   * - ``link_train``
     - every link trains, ``LINK_STATUS``, the counters and ``IRQ_STATUS``
       stay clean over 4,096 idle cycles, and every hub answers PING
   * - ``ping``
     - PING to each hub, BAD_LEN for a payload and BAD_OPCODE for undefined
       opcodes, with no sequence change
   * - ``reg_read``, ``reg_write``
     - the registers by packet and APB with reset values, access types,
       BAD_ADDR and write-one-to-clear bits, and the stop bits with XOFF and
       XON on the wire
   * - ``hop_past_end``
     - hop counts 3 to 15 answered NO_ROUTE by the last hub
   * - ``bad_crc``, ``abort``
     - bad trailers and ABORT to each hub, with no answer, no effect, the
       counters and the link interrupt checked
   * - ``seq_retry``, ``seq_reset``, ``seq_wrap``
     - cached answers and SEQ_ERR, a reset between a write and its retry, and
       the wrap after 255
   * - ``seq_reset_at_edge``
     - ``seq_reset`` with every reset at the rising edge
   * - ``merge``, ``hold``
     - bursts to all hubs with the tester's receive side held and released
   * - ``xoff_tester``, ``xoff_dn``
     - XOFF from the tester and from hub 0's downstream stop bit, one of them
       meeting hub 1 in the middle of an answer
   * - ``reset_hub0`` to ``reset_hub2``
     - one hub reset alone after a quiet spell between commands, its
       neighbours answering NO_ROUTE for it, and a PING as soon as its
       upstream link is UP again
   * - ``reset_busy_hub1``, ``reset_busy_hub2``
     - hub 1 or hub 2 reset while a write to it (and, for hub 1, a command
       through it) is on the wires or in its buffer. The hub before it
       answers NO_ROUTE, the interrupted write's retry gets SEQ_ERR with
       expected 0, a read is sent as soon as the links are up, and every
       hub's registers and sequence state equal the model at the end.
   * - ``reset_busy_hub1_at_edge``, ``reset_busy_hub2_at_edge``
     - the same tests with every reset at the rising edge
   * - ``apb_collide``
     - APB transfers meeting packet accesses on the same register
   * - ``apb_first_cycle``
     - an APB read and write in the first cycle after each hub's reset
   * - ``latency``
     - REG_READ latency through one, two and three hops
   * - ``noise_1`` to ``noise_3``
     - random traffic with half-bit flips at 1e-4 and retries, with the
       registers and ``SEQ_STATE`` equal to the model at the end
   * - ``shift_single_hub0`` to ``shift_single_hub2``
     - shifts of 1, 31, 32, 33, 255, 256, 257, 4,095 and 4,096 bits into
       segments of each hub, loaded, committed and read back, with every pin
       of each commit, the update register and the capture data checked
       against the model
   * - ``shift_read_all``
     - SHIFT_READ of every chunk after a full and a partial commit
   * - ``shift_alternate``
     - commits to every hub alternating between the banks
   * - ``shift_sustained_p2``, ``shift_sustained_m2``
     - three 4,096-bit shifts to hub 2, the loads of the next bank streaming
       while the previous bank shifts out, with each hop 2% faster or slower
       than the one above. Every command-direction link must be busy at
       least 95% of the time from the first flit.
   * - ``shift_codes``
     - NOT_READY, BAD_ADDR, BAD_LEN, SEQ_ERR, BUSY and NO_POWER from the
       shift commands of hub 0 (``shift_dr5`` and ``shift_r1`` produce
       ABORTED)
   * - ``shift_retry``
     - a commit whose answer is corrupted on the wire, retried while it runs
       and after it ends, updates its segment once
   * - ``shift_hop_past_end``
     - shift commands past the last hub answered NO_ROUTE, with nothing
       staged
   * - ``shift_dr2`` to ``shift_dr5``, ``shift_dr5_wake``, ``shift_r1``,
       ``shift_r2``, ``shift_l1``
     - the design review cases of the same name
   * - ``shift_reset_hub0`` to ``shift_reset_hub2``
     - one hub reset in mid-shift with no update pulse, a shift command as
       soon as its links are up, and the interrupted commit retried
   * - ``shift_reset_hub0_at_edge`` to ``shift_reset_hub2_at_edge``
     - the same tests with every reset at the rising edge
   * - ``shift_noise_1`` to ``shift_noise_3``
     - three rounds of loads, commits and reads to every hub (4,096 bits to
       hub 2) with half-bit flips at 1e-4 on every wire and retries. No
       corrupted command executes, the update counts equal the model's, and
       the credits are at rest after 16 clean packets.
   * - ``shift_first_cycle``
     - each hub reset for less than the lock time-out and released as the
       START of a SHIFT_LOAD and then of a SHIFT_COMMIT reaches it. Neither is
       answered nor moves a segment, and both are answered when resent.
   * - ``shift_first_cycle_at_edge``
     - ``shift_first_cycle`` with every reset at the rising edge
   * - ``shift_random_1`` to ``shift_random_3``
     - a random mix of every command to random hubs, also past the last hub,
       with random banks, chunks, segments, lengths and sequence numbers,
       answers corrupted on the wire and retried, XOFF from the tester and one
       hub reset per seed. A command that the tester model gives up on (it
       loses its receive lock and ends the packet with ABORT) is sent again
       with the same sequence number. Every answer, update register and update
       count is checked against the model, and ``SEQ_STATE`` at the end shows
       that each state-changing command ran once.
   * - ``mem_boot_clean``, ``mem_boot_seven``, ``mem_boot_all8``
     - full-size boots of hub 1 with no fault and with seven and eight
       repaired instances, each within 174,032 cycles
   * - ``mem_boot_three``
     - all three hubs booting together, hub 1 with mixed faults
   * - ``mem_boot_shift``
     - hub 1 booting with three repaired instances (a stuck-at, a
       transition and a coupling fault in rows 17, 511 and 42), then
       committing 257 and 4,096 bits into its own segments and 33 bits into
       a segment of hub 2 through it, each read back. This is also the
       gate-level chain test.
   * - ``mem_row_faults``, ``mem_two_rows``, ``mem_spare_fault``
     - several faults in one row, faults in two rows, and faults in the spare
       row
   * - ``mem_checker``
     - a coupling fault that only the checkerboard background finds
   * - ``mem_off_first``, ``mem_off_chain``, ``mem_off_rerun``
     - power-off in the first pass, in the chain operation and in the re-run,
       with the 64-cycle stop checked on the pins
   * - ``mem_watchdog``
     - watchdog expiry in the first pass, with the test bus quiet after it
   * - ``mem_watchdog_commit``
     - a firmware run whose watchdog expires while a 4,096-bit commit shifts,
       with no update pulse, the segment pins quiet within 64 cycles and the
       bank answering ABORTED
   * - ``mem_reload``, ``mem_reload_invalid``, ``mem_reload_chain``,
       ``mem_reload_after_off``
     - reloads of a valid record, of invalid entries and with a failing chain
       check, and a reload after a power-off in the re-run
   * - ``mem_reload_expiry``
     - a reload of hub 2 whose watchdog, 2^6 cycles from the model's chain
       length, expires before the reload's update pulse while the live states
       of the earlier wake hold a repair. Every instance must end UNREPAIRABLE
       with its timeout flag, with the watchdog interrupt, memory-ready, no
       update pulse and the record unchanged. A clean reload follows. An
       expiry between the last chain shift and the copy needs a power of two
       in a window of about 4 cycles, and no hub of the chain has one, so the
       test prints that it is left out.
   * - ``mem_chain_broken``
     - a stuck chain return in a BIST run, then the chain mended
   * - ``mem_start_bit``
     - the start bit ignored while the domain is off, a firmware run while
       memory is ready, and no second run after it
   * - ``mem_record_write``
     - record writes refused while the sequencer runs and accepted while it
       is idle and while the domain is off
   * - ``mem_repair_again``
     - a second run with the same faults started by the start bit, a new
       wake with the old repairs still in the latches, and three runs from
       random latch contents, each repairing the same rows
   * - ``mem_reset_bist``
     - a hub reset in mid-BIST with an APB read in the first cycle after it
   * - ``mem_random_1`` to ``mem_random_3``
     - all three hubs at once with random faults, boot modes, programs,
       latches and watchdogs, power-off and expiry in random phases, firmware
       runs and register writes by APB and by packet at random times, every
       register read and ``o_mem_ready`` checked against the model
   * - ``mem_first_cycle``
     - a reset with the wake request held through it, an APB read in the
       first cycle after it and the first packets during the new run
   * - ``mem_reset_awake_hub0`` to ``mem_reset_awake_hub2``
     - a reset at one clock edge of a hub whose wake is acknowledged, while
       reads to it and through it are on the wires. Just after the reset
       edge every output that reset drives low is low, and so are the
       companion's outputs but ``o_dat_busy``, which is high. An APB read of
       a repaired instance's ``RECORD`` in the first cycle after reset
       returns the reset value. The run that the held wake request starts
       must end with the model's live states, records and status, and the
       wake acknowledge rises with memory ready. Memory ready may not come
       before one cycle per march operation over the largest instance that
       stays to the end of each pass, nor after the model's run bound. Reads
       that were lost or answered NO_ROUTE are sent again once the links are
       up, every hub answers PING, and the registers and ``SEQ_STATE`` of
       every hub equal the model at the end. The error counters and link
       interrupt of the reset hub are not predicted, because a neighbour can
       still be sending when so short a reset ends. Hub 1 boots before the
       reset with two march elements to save run time.
   * - ``mem_reset_short_hub0`` to ``mem_reset_short_hub2``
     - the same checks for a reset at one clock edge in the first pass of a
       boot, before the wake is acknowledged, and then for resets of two and
       three edges of the acknowledged hub in mid-traffic
   * - ``mem_reset_awake_hub0_at_edge`` to ``mem_reset_awake_hub2_at_edge``,
       ``mem_reset_short_hub0_at_edge`` to ``mem_reset_short_hub2_at_edge``
     - the same checks with every reset at the rising edge. The last reset
       edge is then the edge at which the release is assigned, and no
       assertion may fail at the edge after it.
   * - ``mem_falls_apart_hub0`` to ``mem_falls_apart_hub2``
     - the wake request and the supply of one hub falling in consecutive
       hub cycles, in both orders, in the first pass of a BIST run and with
       memory ready. After each pair of falls the pins must be quiet within
       64 cycles, ``o_mem_ready`` and ``o_wake_ack`` low, and the live
       states, records, interrupts, ``SEQ_STATUS`` and repair latches as the
       model predicts. A whole boot predicted by the model follows the stops
       in the first pass and each stop with memory ready. Hub 1 runs with two
       march elements to save run time.
   * - ``lbist_fields``
     - the companions' control registers through packets: reset values of
       every field, NO_POWER while the domain sleeps, legal and refused
       values of every writable field, read-only and absent fields (MASK_HI
       of the 32-chain companion), the unassigned ops, STOP and EXIT in IDLE
   * - ``lbist_signature``
     - a logic BIST run on each companion with no fault, its signature equal
       to the model's, every chain shift and capture pulse on the
       specification's schedule, DONE with PATTERN_COUNT equal to P, then EXIT
   * - ``lbist_faults``
     - a stuck-at and a slow-to-rise fault on each companion, each giving the
       model's faulty signature, different from the good one
   * - ``lbist_delay_pulses``
     - a slow-to-rise fault caught with two capture pulses and missed with one
   * - ``lbist_rates``
     - shift rates 1, 2, 4 and 8 giving one signature, with run times on the
       specification's formula, growing by (P + 1)(L - 1)(R - 1)
   * - ``lbist_lb1``
     - LB1: a two-cycle path that passes at interval 2 and fails at interval
       1, and a delay fault on a one-cycle path caught at interval 2
   * - ``lbist_mask_hi``
     - LB4: an unknown source in chain 35 of the 40-chain companion. Unmasked,
       the model marks the signature unknown and it is not compared. Masked
       through MASK_HI, the signature equals the model's.
   * - ``lbist_status_run``
     - STATUS and PATTERN_COUNT read during a long run, which still ends with
       the signature of an undisturbed run
   * - ``lbist_stop``
     - STOP in mid-shift and in mid-window (STOPPED, test mode held, no
       further chain shift, the signature of the shifts up to the STOP), and
       EXIT in mid-run with the domain held in reset
   * - ``lbist_refusals``
     - START_BIST and START_SCAN refused while the domain sleeps,
       START_SCAN refused with W + L + D of 4,097 and with L of 4,096 and
       taken at exactly 4,096, and START_BIST, WRITE and START_SCAN refused
       while a run goes on
   * - ``lbist_power_off``
     - the power-off request and a power-good drop, each in mid-shift and in
       mid-window, with the abort in the specified cycle, ABORTED, and
       PATTERN_COUNT and SIGNATURE held. A power-off request in IDLE changes
       nothing, and one in DONE aborts.
   * - ``lbist_reset``
     - LB2: hub 2 reset with its companion in mid-run, every companion output
       low from the second reset cycle except ``o_dat_busy``, which is high,
       the domain held in reset with its cells cleared until its next wake,
       and a run from the start passing
   * - ``lbist_reset_at_edge``
     - ``lbist_reset`` with every reset at the rising edge
   * - ``lbist_limits``
     - runs of one shift per group, of one pulse without settle cycles, of the
       longest window at rate 8, with a chain length above every chain and
       with chains masked through MASK_LO, and STOP in DONE changing nothing
   * - ``lbist_run_time``
     - one run of 20 patterns of 32 shifts at rate 2 measured from the
       START_BIST update to DONE and printed beside the specification's T
   * - ``scan_random``
     - random compressed patterns on both companions at once (hub 2 through
       three hops), with random W, N, I and S, a stuck-at cell and two chains
       masked on hub 1, an unknown source in chain 35 of hub 2 behind its
       MASK_HI bit and one commit without capture. Every chain load is checked cell by cell and
       every response read back is compared with the model, and the data
       updates, the domain's capture edges and PATTERN_COUNT count every
       commit once. In this and every other ``scan_*`` test the pins of each
       capture window and the busy bit from the last chain shift to the
       cycle after the window follow the specified schedule.
   * - ``scan_max_length``
     - LB5: START_SCAN refused with L of 4,096 and with W + L + D of 4,097,
       taken with W 0 and L 4,092, then full-length patterns of 4,096 bits
       checked against the model
   * - ``scan_short_commit``
     - LB5: a data commit one bit short and one bit long, each setting the
       length error flag with its count in STATUS, the window taken all the
       same, and the flag cleared by EXIT and by START_SCAN
   * - ``scan_busy_outside``
     - data commits in IDLE, STOPPED and after EXIT answered BUSY by the
       hub without a sequence step (the same number refused twice), the
       commit taken after START_SCAN, and START_SCAN, START_BIST and WRITE
       refused with BUSY in SCAN
   * - ``scan_lb3``, ``scan_lb3_hub2``
     - LB3 on the companion of hub 1 and of hub 2: two data commits back to
       back, the second decided in each of the first ten cycles after the
       first one's update pulse. Every second
       commit is answered BUSY or runs whole, the busy pin is low in the
       decision cycle of every commit taken, and both banks read back equal
       the model. The test prints the offsets it produced.
   * - ``scan_noise_1``
     - compressed patterns on both companions with half-bit flips at 1e-4 on
       every wire and retries. Each pattern is applied exactly once, by the
       data updates, the capture edges and PATTERN_COUNT, and the responses
       equal the model.
   * - ``scan_power_off``
     - a power-good drop on hub 1 and a power-off request on hub 2 while a
       data commit shifts. The abort acts in the specified cycle, the
       companion reports ABORTED with the shift count of the shifts before
       the abort cycle in STATUS, the hub's commit ends with no update pulse
       and its bank answers ABORTED, a start is refused while the domain
       sleeps and a data commit is answered BUSY, and compressed mode works
       again after the next wake.
   * - ``scan_abort_generator``
     - the commit of ``scan_power_off`` with random tester bits. G must hold
       the steps of every shift of the stopped commit before the abort cycle,
       and START_SCAN keeps it, so the chain inputs in SCAN show it until the
       next capture pulse. In ``scan_power_off`` the stopped commit carries
       zero bits, which keep G at 0.
   * - ``scan_boot``
     - compressed patterns on hub 1 while its march boot repairs four
       instances, both results equal to their models
   * - ``scan_cost``
     - cycles per compressed pattern at L 256 and W 32 on each companion,
       from the first START of its loads to the last END of its read
       answers, one pattern at a time and streamed through both banks

Gate level and equivalence
--------------------------

The layout run of a release (``make pnr``) checks the netlists of the
default build (``HUB_ID`` 0, 8 instances of 2,048 words, 32 segments) with
the targets below. The tools that run them and their settings are listed in
``tools/README.rst``. ``make test`` runs none of them.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - target
     - check
   * - ``make pnr-eq``
     - The routed netlist is proved equal to the RTL by the equivalence
       checker, with the two staging RAM macros (``fakeram7_256x32``)
       compared at their pins. Only a proof passes. A difference, no answer
       within the budget or a refused input fails the target.
       ``make synth-eq`` runs the same check on the netlist of
       ``make synth``.
   * - ``make pnr-gl``
     - The tests of ``dv/tests/cases/gate.list`` run on the synthesized
       netlists of the hub and of the logic BIST companion at 32 chains in
       the second simulator, four-state from unknown values and without cell
       delays, with the PDK's RVT cell models. The companion's netlist is
       ``build/pnr/sbr_lbist/synth/sbr_lbist.v`` unless
       ``GL_LBIST_NETLIST`` names another one, such as that of
       ``make synth-lbist`` (``build/synth/sbr_lbist/sbr_lbist.v``).

A change that touches only simulation code, such as the assertion sections
of the RTL or the testbenches, is checked without a new layout. ``make synth``
of the changed tree must write the same netlists as ``make synth`` of the
release, and ``make synth-eq``, run in the changed tree with ``BUILD`` naming
the release's build folder, must prove the release's netlists equal to the
changed RTL. The RTL of this tree differs from release 1.1 only in its
assertion sections (design review F3 and F4). Both netlists of ``make synth``
are byte for byte those of release 1.1, and ``make synth-eq`` proved the
netlists of release 1.1 equal to this RTL, the hub in 4 s and the companion
in 1 s. The layout was not run again.

The gate-level tests are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - checks
   * - ``gate_chain_mem_boot_shift``
     - the chain test ``mem_boot_shift`` with the netlist in place of hub 1
   * - ``gate_reset_x_1``, ``gate_reset_x_16``
     - the netlist alone (``dv/gate/tb_reset_x.sv``) from unknown state
       through a reset of one and of 16 cycles, with every control output
       known from the first reset edge to 2,000 cycles after reset
   * - ``gate_chain_lbist_signature``
     - the chain test ``lbist_signature`` with the companion netlist in place
       of hub 1's companion
   * - ``gate_chain_scan_random``, ``gate_chain_scan_busy_outside``
     - the chain tests ``scan_random`` and ``scan_busy_outside`` with the
       companion netlist in place of hub 1's companion
   * - ``gate_lbist_reset_x_1``, ``gate_lbist_reset_x_16``
     - the companion netlist alone (``dv/gate/tb_lbist_reset_x.sv``) from
       unknown state through a reset of one and of 16 cycles, with every
       output known and at its reset value from the first reset edge to
       2,000 cycles after reset

Hub 1 of the chain testbench has the sizes of the default build but
``HUB_ID`` 2. The gate-level file list ``dv/gate/tb_chain_gate.f`` defines
``SBR_HUB1_TOP`` as the wrapper ``sbr_top_gl`` and ``SBR_HUB1_ID`` as 0, so
hub 1 carries the identity of the default build and the reference model
predicts its answers with it. The other two hubs stay RTL. The wrapper
(``dv/gate/sbr_top_gl.sv``) refuses any parameters other than the default
ones and delays every output by 50 ps. The netlist has no delays, so a model
that samples a hub output on the clock edge that changes it would otherwise
race the flip-flop behind it. The netlist's module is renamed
``sbr_top_netlist`` at run time so that it can sit beside the RTL hubs. The
staging RAM macros are simulated by ``dv/gate/fakeram7_256x32.sv``, which
has the pins of the macro's LEF and Liberty views and, like the model in the
RAM wrapper, drives ``rd_out`` only in the cycle after a read.

The companion of hub 1 has 32 chains, the size of ``make synth-lbist``. The
file list ``dv/gate/tb_chain_lbist_gate.f`` defines ``SBR_LBIST1_TOP`` as the
wrapper ``sbr_lbist_gl``, which places the companion netlist there, renamed
``sbr_lbist_netlist``, and delays every output by 50 ps for the reason given
above. The netlist has no parameters, so the wrapper refuses any
``NUM_CHAINS`` other than 32. The three hubs and the companion of hub 2 stay
RTL. The chain testbench's model predicts the companion's pins, control
answers, compressed responses and signatures exactly as in the RTL runs.

No entry of the gate-level list starts from random values. The simulator's
two-state start can be given the netlist's module, but it then runs the
netlist in two states. The cell models are pessimistic about unknown values,
so a value that the four-state run gives as 0 or 1 is the value of every
start, and a pass from unknown values covers every random start. The RTL runs
need the random start because an ``if`` or ``case`` in the RTL can take an
unknown condition as false and hide a state that reset leaves alone, and the
netlist has no such statements.

The reset test drives every input to its idle value: both receive wires
low, ``i_pwr_good`` high, ``i_wake_req`` low, APB idle, and the test bus read
data and the chain and segment returns 0. ``i_rst_n`` is unknown until the
first falling clock edge, is then held low for the number of rising edges
given by ``+reset_cycles`` and is released at a falling edge. The interface
specification asks for no reset length beyond the first rising edge with
``i_rst_n`` low, so one edge is the shortest reset, and 16 cycles is the
reset of the chain testbench. A quarter period after every rising edge the
test checks that these outputs are 0 or 1: both send wires, ``o_tb_sel``,
``o_tb_we``, ``o_rep_shift``, ``o_rep_update``, ``o_seg_sel``,
``o_seg_capture``, ``o_seg_shift``, ``o_seg_update``, ``o_mem_ready``,
``o_wake_ack``, ``o_irq``, ``o_pready`` and ``o_pslverr``.

The companion's reset test drives ``i_pwr_good`` high, ``i_wake_req`` low,
both segment selects, capture, shift, update and TDI low and the chain
outputs 0, and drives ``i_rst_n`` as the hub's reset test does. A quarter
period after every rising edge it checks that ``o_test_mode``,
``o_scan_en``, ``o_clk_en``, ``o_chain_si``, ``o_ctl_tdo``, ``o_dat_tdo`` and
``o_dat_busy`` are 0 or 1, that the four outputs toward the domain are low
and that ``o_dat_busy`` is high. In reset it also checks that both segment
outputs are low. These are the values of reset and of IDLE in section "Stop,
power and reset" of the interface specification, and with the domain asleep
the companion stays in IDLE.

Measured figures
~~~~~~~~~~~~~~~~

The figures below are from one run of ``make pnr`` on the RTL of release 1.1,
in which both layouts and the equivalence checks ran in turn, and one run of
``make synth-eq`` with two jobs. The synthesized netlists of the layout run
are the same files as those of ``make synth`` (hub 8,768 cells and 1,462
flip-flops, companion 1,651 cells and 350 flip-flops), and the routed
netlists (13,191 and 2,456 cells without fill) came from them.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - check
     - netlist
     - result
   * - ``make synth-eq``, hub
     - synthesized
     - equivalent, 130 output bits and 86 macro input pins compared, 29 s
   * - ``make synth-eq``, companion
     - synthesized
     - equivalent, 38 output bits compared, 9 s
   * - ``make pnr-eq``, hub
     - routed
     - equivalent, 130 output bits and 86 macro input pins compared, 16 s
   * - ``make pnr-eq``, companion
     - routed
     - equivalent, 38 output bits compared, 5 s

The companion's gate-level tests were run with ``make pnr-gl JOBS=3`` on
the netlists of ``make synth`` of this release (the companion at 32 chains has
1,651 cells and 350 flip-flops), with ``GL_NETLIST`` and ``GL_LBIST_NETLIST``
naming them. All eight tests of the list passed, the hub's three among them.
Earlier runs of the companion's chain tests, one at a time on a shared and
loaded machine, gave the times below, with the user CPU time beside the wall
time. The RTL times are those of the same test in the second simulator with
the RTL companion, also from unknown values.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - test
     - netlist
     - result
   * - ``gate_chain_lbist_signature``
     - synthesized
     - pass, 53 s (39 s CPU), RTL 53 s (40 s CPU)
   * - ``gate_chain_scan_random``
     - synthesized
     - pass, 72 s (57 s CPU), RTL 62 s (50 s CPU)
   * - ``gate_chain_scan_busy_outside``
     - synthesized
     - pass, 30 s (21 s CPU), RTL 35 s (29 s CPU)
   * - ``gate_lbist_reset_x_1``, ``gate_lbist_reset_x_16``
     - synthesized
     - pass, under 1 s each

A copy of the companion netlist with the data input of one MISR flip-flop
(``u_cmp.misr_r[5]``) tied low failed ``gate_chain_lbist_signature`` at the
capture of hub 1's signature, which shows that hub 1's companion is the
netlist and that its signature is compared with the model.

Coverage
--------

``make coverage`` builds every testbench of the regression list with
Verilator's ``--coverage-line`` (statement blocks and the arms of every
``if``, ``case`` and ``?:``) and ``--coverage-user`` (cover properties),
without toggle coverage. It runs each test once into its own data file in
``build/coverage/dat/``, merges them with ``verilator_coverage`` and reports
per RTL file with ``dv/coverage_report.py``. Only ``rtl/*.sv`` is counted.

A line is covered when a coverage point that spans it was hit. A branch is
one arm of a decision and is covered when that arm was taken. Points are
counted per module, so an arm taken in any instance or any test covers it.
``build/coverage/annotate/`` holds the sources annotated with
``verilator_coverage --annotate-points``, and ``build/coverage/summary.txt``
the report.

The target fails when the line or the branch figure of all RTL files together
is below 90%, when a test fails or produces no coverage data (a failed
assertion or ``$fatal`` ends the simulator before it writes the file), or
when no data is produced at all. It also fails when a cover point of a file
named in ``COVERAGE_REQUIRED`` (``dv/coverage.mk``) was not reached or is
missing from the data, for example because the testbench that holds its unit
was not built with it. Only the companion's file
``dv/cover/sbr_lbist_cover.sv`` is named there. The hub's points are reported
without being required, because ``c_xoff_at_packet_end`` has not been reached.
A test in ``dv/tests/known_failures.list`` is reported and does not fail the
target.

``COVERAGE_ONLY`` restricts a run to the tests whose names match a regular
expression, and ``COVERAGE_TOPS`` to the testbenches that get the cover point
files. The companion's own run is::

   make coverage JOBS=2 COVERAGE_ONLY='^unit_lbist_(?!seq_|model_)' \
     COVERAGE_TOPS='tb_lbist_1 tb_lbist_32 tb_lbist_40 tb_lbist_64'

Exclusions are listed in ``dv/coverage_exclusions.txt``, one per line as the
file, the line or range of lines and the reason. An exclusion removes those
lines and the branches that start on them, and the report prints every
exclusion.

Measured figures
~~~~~~~~~~~~~~~~

The figures below are from one run of ``make coverage JOBS=3`` with the 154
tests of the list, all 79 chain tests among them, every one of which passed.
``sbr_apb.sv``, ``sbr_top.sv`` and ``sbr_pkg.sv`` hold no line or branch
coverage point. The two branches not taken are the saturating arm of the owed
token sum in ``sbr_credit.sv`` and the ``else`` arm after
``else if (i_stage_grant)`` in ``sbr_iae_cmd.sv``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - file
     - lines
     - branches
   * - ``sbr_bist.sv``
     - 120 of 120
     - 64 of 64
   * - ``sbr_crc16.sv``
     - 12 of 12
     - 5 of 5
   * - ``sbr_credit.sv``
     - 118 of 118
     - 54 of 55
   * - ``sbr_iae_cmd.sv``
     - 181 of 181
     - 138 of 139
   * - ``sbr_iae_resp.sv``
     - 70 of 70
     - 47 of 47
   * - ``sbr_iae_shift.sv``
     - 61 of 61
     - 39 of 39
   * - ``sbr_link_port.sv``
     - 10 of 10
     - 4 of 4
   * - ``sbr_link_rx.sv``
     - 138 of 138
     - 62 of 62
   * - ``sbr_link_tx.sv``
     - 96 of 96
     - 23 of 23
   * - ``sbr_man_rx.sv``
     - 70 of 70
     - 28 of 28
   * - ``sbr_man_tx.sv``
     - 13 of 13
     - 5 of 5
   * - ``sbr_ram_sp.sv``
     - 7 of 7
     - 6 of 6
   * - ``sbr_regs.sv``
     - 128 of 128
     - 57 of 57
   * - ``sbr_repair.sv``
     - 155 of 155
     - 62 of 62
   * - ``sbr_resp_arb.sv``
     - 44 of 44
     - 19 of 19
   * - ``sbr_router.sv``
     - 28 of 28
     - 15 of 15
   * - ``sbr_rx_fifo.sv``
     - 27 of 27
     - 25 of 25
   * - ``sbr_seq.sv``
     - 118 of 118
     - 68 of 68
   * - ``sbr_stage.sv``
     - 11 of 11
     - 5 of 5
   * - ``sbr_sync.sv``
     - 7 of 7
     - 2 of 2
   * - total
     - 1,414 of 1,414 (100.0%)
     - 728 of 730 (99.7%)

The companion's figures below are from one run of the companion's command
above (with ``JOBS=3``), with the 41 entries of ``tb_lbist`` in the list.
All 41 passed and every cover point of the companion was reached. No
exclusion applies to the companion's files. The chain testbench was not part
of this run.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - file
     - lines
     - branches
   * - ``sbr_lbist_cmp.sv``
     - 18 of 18
     - 5 of 5
   * - ``sbr_lbist_ctrl.sv``
     - 106 of 106
     - 60 of 60
   * - ``sbr_lbist_gen.sv``
     - 19 of 19
     - 12 of 12
   * - ``sbr_lbist_seq.sv``
     - 156 of 156
     - 79 of 79
   * - ``sbr_sync.sv``
     - 7 of 7
     - 2 of 2
   * - total
     - 306 of 306 (100.0%)
     - 158 of 158 (100.0%)

Six exclusions are listed. Five are the ``default`` arm of a state ``case``
whose named states fill or bound the state register (``sbr_link_rx.sv``
twice, ``sbr_bist.sv``, ``sbr_iae_shift.sv`` and ``sbr_seq.sv``). The sixth is
the clear arm of the error counter function in ``sbr_link_port.sv``, whose
count the open simulator loses because the arm ends in ``return``. Exclusions
name line numbers, so they must be checked again whenever their file changes.

The unit and link port tests alone exceed the 90% target for lines and
branches, so the chain tests add cover points of the whole hub rather than
line or branch coverage. The cover points of the receive buffer read its
retag condition as the abort with an entry left unread after the cycle
(``i_abort && count_nxt != 0``). They were once bound to a signal that a
rework of the buffer removed, which the bind then created as an undriven
net, so ``c_abort_retag_push`` went unreached and the other buffer points
counted that net. With the condition written in the bind, a run of
``unit_rx_fifo``, ``unit_link_port_smoke``, ``link_frame_flit`` and
``link_lock_loss`` reached all five. ``COVERAGE_SKIP`` in
``dv/coverage.mk`` names the tests that the coverage run leaves out, each
with its reason, and the report lists them. It is empty.

Cover points
------------

The cover points are labelled cover properties in ``dv/cover/sbr_cover.sv``,
bound into ``sbr_top``, ``sbr_link_rx``, ``sbr_credit``, ``sbr_rx_fifo``,
``sbr_iae_cmd``, ``sbr_iae_shift`` and ``sbr_seq`` in every testbench that
contains them (``COVERAGE_TOPS`` in ``dv/coverage.mk``). Covergroups are not
used because the open simulator samples every instance of a covergroup from
one instance. Points that are a single arm of the RTL are read from branch
coverage instead. The report lists every cover property with its count and
the tests that reach it.

The last column gives the tests that reached each point in the runs made so
far. For the points of the link and the top level these are the last
complete coverage run, made before the shift path and the memory side were
built. For the points of the command engine, the commit engine and the
sequencer they are the unit-level run above. A row that names another run
says so.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - cover point
     - measured by
     - reached by
   * - response OK, SEQ_ERR, NO_ROUTE, BAD_OPCODE, BAD_LEN, BAD_ADDR leaving
       a hub upstream
     - ``c_rsp_*``
     - OK: every chain test. SEQ_ERR: ``seq_retry``, ``seq_reset``,
       ``seq_wrap``, ``noise_*``. NO_ROUTE: ``hop_past_end``,
       ``reset_hub1``, ``reset_hub2``. BAD_OPCODE: ``ping``. BAD_LEN:
       ``ping``, ``reg_read``, ``seq_retry``. BAD_ADDR: ``reg_read``,
       ``reg_write``, ``seq_retry``, ``noise_*``
   * - response BUSY, ABORTED, NOT_READY, NO_POWER, REFUSED
     - ``c_rsp_*``
     - BUSY, NOT_READY and NO_POWER: ``shift_codes``, in a separate run of
       ``ping``, ``reg_write`` and ``shift_codes``, which has no test that
       produces ABORTED or REFUSED. At unit level ``unit_engine`` reaches
       every one
   * - every symbol kind received while locked: IDLE, START, END, ABORT,
       RESYNC with each id, TOKEN, RREQ, XOFF, XON, RACK with each id
     - ``c_sym_*``
     - IDLE, START, END, TOKEN, RESYNC and RACK: nearly every test. ABORT:
       ``abort``, ``link_lock_loss``, ``noise_*``, ``link_noise_*``. RREQ:
       ``link_frame_*``, ``link_forged_token``, ``link_model_c1``,
       ``noise_*``. XOFF: ``reg_write``, ``xoff_tester``, ``xoff_dn``,
       ``link_xoff_boundary``, ``link_xon_lost``. XON: the same without
       ``link_xon_lost``
   * - resync after the 16th packet
     - ``c_resync_packets``
     - ``link_resync16``, ``merge``, ``noise_*`` and most longer tests
   * - resync after a framing error
     - ``c_resync_frame_error``
     - ``link_frame_*``, ``link_forged_token``, ``reset_hub0`` and
       ``reset_hub1`` (neighbours of the reset hub), ``noise_*``
   * - resync on RREQ
     - ``c_resync_rreq``
     - ``link_frame_*``, ``link_forged_token``, ``link_noise_*``,
       ``noise_*``
   * - resync after 1,024 cycles of credit starvation
     - ``c_resync_starvation``
     - ``hold``, ``merge``, ``xoff_tester``
   * - resync for training
     - ``c_resync_training``
     - every test that trains a link
   * - marker sent again after the RACK time-out
     - ``c_resync_retry``
     - ``link_lost_marker``, ``link_lost_rack``, ``link_model_c1``,
       ``link_lock_loss``, ``noise_2``, ``noise_3``
   * - second resync queued behind an outstanding one
     - ``c_resync_queued``
     - ``link_noise_3``, ``noise_1``, ``noise_2``
   * - XOFF received in the middle of a packet, the packet finishes
     - ``c_xoff_mid_packet``
     - ``link_xoff_boundary``, ``xoff_dn``
   * - XOFF received between packets
     - ``c_xoff_between_packets``
     - ``reg_write``, ``xoff_tester``, ``xoff_dn``, ``link_xoff_boundary``,
       ``link_xon_lost``
   * - XOFF received in the cycle the packet ends
     - ``c_xoff_at_packet_end``
     - not reached
   * - XON lost, the lease runs out
     - ``c_stop_lease_expired``
     - ``link_xon_lost``
   * - abort retags the newest unread entry
     - ``c_abort_retag``
     - ``abort``, ``link_forged_token``, ``noise_*``, ``unit_rx_fifo``
   * - abort retags an entry pushed in the same cycle
     - ``c_abort_retag_push``
     - ``unit_rx_fifo``
   * - abort with an empty buffer sets the pending bad end
     - ``c_abort_pending``
     - ``abort``, ``link_frame_*``, ``link_lock_loss``, ``noise_*``
   * - abort in the cycle the last entry leaves falls back to pending
     - ``c_abort_pending_last_leaving``
     - ``unit_rx_fifo``
   * - abort while a pending bad end is still unread
     - ``c_abort_while_pending``
     - ``unit_rx_fifo``
   * - framing error kinds: violation or code error, boundary symbol inside a
       flit, stray data bit, START inside a packet, END out of place, length
       above 8, buffer full, DOWN inside a packet
     - branches of the packet framing in ``sbr_link_rx``
     - violation or code error: ``link_frame_flit``, ``link_frame_symbol``,
       ``noise_*``. DOWN inside a packet: ``link_lock_loss``. Stray data bit
       or a bit after the trailer: ``reset_hub0``, ``apb_first_cycle``,
       ``noise_*``, ``link_noise_1``. Boundary symbol, START or END inside a
       flit or packet: ``link_noise_2`` only. Length above 8:
       ``link_frame_length``. Buffer full: ``link_forged_token``. A symbol
       other than END after the trailer, and END outside a packet:
       ``unit_link_rx`` only
   * - each hub reset alone with a flit moved through it in the 512 cycles
       before
     - ``c_reset_busy_hub1`` to ``_hub3`` (by HUB_ID)
     - hub 0: ``reset_hub0``, ``seq_reset``, ``apb_first_cycle``,
       ``noise_2``. Hub 1: ``noise_3``, and ``reset_busy_hub1`` in a separate
       run of the two busy reset tests. Hub 2: ``reset_busy_hub2`` in that
       run. ``reset_hub1`` and ``reset_hub2`` reach neither, because they
       reset their hub after 512 cycles without a flit through it
   * - APB access in the first cycle after each hub's reset
     - ``c_first_access_hub1`` to ``_hub3`` (by HUB_ID)
     - ``apb_first_cycle``
   * - every response code of SHIFT_LOAD (OK, BUSY, BAD_LEN), SHIFT_COMMIT
       (OK, SEQ_ERR, BUSY, BAD_ADDR, BAD_LEN, NO_POWER, NOT_READY) and
       SHIFT_READ (OK, BUSY, ABORTED, NOT_READY, BAD_LEN)
     - ``c_load_*``, ``c_commit_*``, ``c_read_*`` in ``sbr_iae_cmd``
     - ``unit_engine``, every code
   * - commit lengths 1, 31, 32, 33, 255, 256, 257, 4,095 and 4,096, and a
       commit with capture from each bank
     - ``c_length_*``, ``c_commit_bank0_capture``,
       ``c_commit_bank1_capture`` in ``sbr_iae_shift``
     - ``unit_shift_lengths`` every length, ``unit_shift_back_to_back``,
       ``unit_shift_stop``, ``unit_engine`` some
   * - a stop before the first shift, during the shift, at the capture
       pulse, and a commit that ends with abort
     - ``c_stop_before_shift``, ``c_stop_mid_shift``, ``c_stop_at_capture``,
       ``c_abort``
     - ``unit_shift_stop``, and ``unit_engine`` for a stop during the shift
   * - every sequencer state
     - ``c_seq_*`` in ``sbr_seq``
     - ``unit_memctl_*``, ``sva_memctl_*``
   * - chain check failure in the clear, repair and reload chain operations,
       reload fallback, watchdog expiry, power-off while running, start bit
       while memory is ready
     - ``c_chain_fail_clear``, ``c_chain_fail_repair``,
       ``c_chain_fail_reload``, ``c_reload_fallback``, ``c_watchdog_expiry``,
       ``c_power_off_running``, ``c_start_bit_rerun``
     - clear and repair chain failures: ``unit_memctl_chain``. Reload chain
       failure and fallback: ``unit_memctl_reload``. Expiry:
       ``unit_memctl_watchdog``, ``unit_memctl_power``. Power-off: every
       ``unit_memctl`` test. Start bit: ``unit_memctl_boot``
   * - two stop cycles in a row, from power inputs that fall one cycle
       apart
     - ``c_stop_twice`` in ``sbr_seq``
     - ``unit_memctl_power_apart``, ``unit_memctl_power_random_*``,
       ``chain_mem_falls_apart_*``

Cover points of the companion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The companion's points are in ``dv/cover/sbr_lbist_cover.sv``, bound into
``sbr_lbist_ctrl``, ``sbr_lbist_seq`` and ``sbr_lbist_cmp`` in the tops named
in ``COVERAGE_LBIST_TOPS`` (``tb_lbist_1`` to ``tb_lbist_64`` and
``tb_chain``). The file sets ``default_nettype none``, so a bind to a signal
that is gone fails the build. The binds into the chain testbench have been
elaborated by the second simulator, but no coverage build of the chain
testbench has been run with them. Every one of its points must be reached
(``COVERAGE_REQUIRED``). An op counts in its update cycle, a window shape in
the last cycle r of the window, and a STOP or a power abort in the cycle v or
a in which it acts. The phases are those of the sequencer (``seq_phase_e``),
because the states alone do not tell a shift from the cycles around it.

The last column gives the tests that reached each point in the companion's
run of the previous section.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - cover point
     - measured by
     - reached by
   * - every op taken: NOP, WRITE, START_BIST, START_SCAN, STOP, EXIT
     - ``c_op_*`` in ``sbr_lbist_ctrl``
     - ``unit_lbist_ops``, ``unit_lbist_random_*`` and most others
   * - BUSY and NO_POWER for each of WRITE, START_BIST and START_SCAN
     - ``c_busy_*``, ``c_no_power_*``
     - BUSY: ``unit_lbist_ops``, ``unit_lbist_random_*``. NO_POWER:
       ``unit_lbist_ops``, ``unit_lbist_power``
   * - RANGE for a configuration value, a read-only field, an absent field
       and a mask bit of a missing chain, LENGTH, BAD_OP for ops 6 and 7
     - ``c_range_value``, ``c_range_read_only``, ``c_range_absent``,
       ``c_range_mask_chain``, ``c_length_start_scan``, ``c_bad_op_6``,
       ``c_bad_op_7``
     - RANGE: ``unit_lbist_fields`` at every size. LENGTH:
       ``unit_lbist_ops``, ``unit_lbist_scan_length``. BAD_OP:
       ``unit_lbist_ops``, ``unit_lbist_random_*``
   * - order of the refusals: BUSY ahead of RANGE and LENGTH, NO_POWER ahead
       of RANGE and LENGTH
     - ``c_busy_over_range``, ``c_busy_over_length``,
       ``c_no_power_over_range``, ``c_no_power_over_length``
     - ``unit_lbist_ops``
   * - BUSY ahead of NO_POWER, an op in cycle a of a power abort
     - ``c_busy_over_no_power``
     - ``unit_lbist_cover_order``
   * - both modes: a run to DONE, a window in each mode, a data shift in SCAN
     - ``c_mode_bist_done``, ``c_mode_bist_window``,
       ``c_mode_scan_window``, ``c_mode_scan_shift``
     - ``unit_lbist_bist_*``, ``unit_lbist_window``, ``unit_lbist_scan*``
       and the random tests
   * - capture pulses N 1 to 4, interval I 1, 2, 4 and 8 with N of 2 or
       more, settle S 0 to 7, each in a completed window
     - ``c_pulses_*``, ``c_interval_*``, ``c_settle_*``
     - ``unit_lbist_bist_signature``, ``unit_lbist_window``,
       ``unit_lbist_scan`` and their other sizes
   * - shift rate R 1, 2, 4 and 8, a group step followed by another of the
       same group
     - ``c_rate_1`` to ``c_rate_8``
     - ``unit_lbist_bist_rates``, ``unit_lbist_bist_signature``
   * - a one from a chain of 32 and up stepped into the MISR
     - ``c_fold_high`` in ``sbr_lbist_cmp``
     - ``unit_lbist_mask``, ``unit_lbist_c40_*`` and ``unit_lbist_c64_*``
       (bist signature, random, mask)
   * - MASK_LO and MASK_HI written with a set bit, and each keeping a one of
       its masked chain out of a MISR step
     - ``c_mask_lo_write``, ``c_mask_hi_write``, ``c_mask_lo_hides``,
       ``c_mask_hi_hides``
     - writes: ``unit_lbist_*fields``, ``unit_lbist_*mask``. Masking:
       ``unit_lbist_mask``, ``unit_lbist_c32_mask``, ``unit_lbist_c64_mask``
   * - STOP in every state: IDLE, BIST, WINDOW, SCAN, DONE, STOPPED, ABORTED
     - ``c_stop_idle`` to ``c_stop_aborted``
     - ``unit_lbist_ops``, ``unit_lbist_random_*``
   * - STOP in every phase of a run: a load cycle with and without a
       generator step, drain, finish, settle, pulse, recover, resume
     - ``c_stop_load_on_shift``, ``c_stop_load_between``, ``c_stop_drain``,
       ``c_stop_finish``, ``c_stop_settle``, ``c_stop_pulse``,
       ``c_stop_recover``, ``c_stop_resume``
     - ``unit_lbist_cover_stop`` every phase, ``unit_lbist_stop`` and
       ``unit_lbist_ops`` some
   * - power abort in every state with test mode: BIST, WINDOW, SCAN, DONE,
       STOPPED
     - ``c_abort_bist`` to ``c_abort_stopped``
     - ``unit_lbist_power``, ``unit_lbist_random_*``,
       ``unit_lbist_cover_power``
   * - power abort in every phase of a run, in SCAN in the cycle after a
       data commit's update and in a compressed-mode window
     - ``c_abort_load_on_shift`` to ``c_abort_resume``,
       ``c_abort_scan_drain``, ``c_abort_scan_window``
     - ``unit_lbist_cover_power`` every one, ``unit_lbist_power`` and the
       random tests some

Some combinations have no point because the design or the hub rules them
out. A power fall in IDLE or ABORTED changes nothing, because test mode is
already low there. A STOP cannot act in the cycle after a data commit's
update or inside a compressed-mode window, because the hub runs one commit
at a time. In the testbench's hub timing the earliest control update after a
data update in cycle u is in cycle u + 43, and the longest window ends in
cycle u + 42 (S 7, N 4, I 8). A STOP in IDLE, DONE, STOPPED and ABORTED is
covered although it changes nothing but the result.

Mutants
-------

A mutant is a deliberate one-line fault. ``dv/mutants/run.py`` applies it to
a copy of ``rtl/`` under ``build/mutants/`` and never to the design.
``dv/mutants/mutants.tsv`` holds one row per mutant with its id, file, line,
operator, old and new text, and the test that must fail on it.

The rows are drawn by ``dv/mutants/draw.py``. It lists every line of the
given files that one of a fixed list of operators applies to, leaving out
declarations and assertions, and uses the first operator in the list that
applies. The operators are, in order: ``==`` to ``!=``, ``!=`` to ``==``,
``&&`` to ``||``, ``||`` to ``&&``, ``+`` to ``-``, ``-`` to ``+``, ``<`` to
``<=``, ``>`` to ``>=``, ``1'b1`` to ``1'b0``, ``1'b0`` to ``1'b1``, a
dropped ``!``, a dropped ``~``, ``&`` to ``|``, ``|`` to ``&`` and a negated
``if`` condition. A line with a condition, a comparison, a state or a
handshake name is a control line, and the others are data lines. Half of the
rows are drawn from each kind with ``shuf`` on a fixed seed. With
``--per-file`` the count is drawn from every file on its own, so that no unit
is left without a row. Ids continue from the highest one in the table.

The table is committed before its rows are run, and later draws only add
rows. A row leaves the table only when its mutant does not build or its line
has gone, so the ids have gaps. A new row takes the test that
``dv/mutants/tests.map`` names for its file, and a file's rows run in
``make mutants`` once the file is listed in ``dv/mutants/enabled.list``.
``MUTANT_IDS`` selects rows, for example ``make mutants MUTANT_IDS=M53-M66``.

Each mutant is built and its test run in the second simulator with the plus
arguments and seed of its entry in the regression list. A mutant is killed
when its test does not pass, whether from a failed check or from the
testbench's cycle watchdog. A build error or the wall-clock time-out of 600 s is an
error and not a kill. A survivor that has a proof in ``dv/mutants/proofs/``
is proved equivalent to the design by eqy in the same run. Any other survivor
fails the target unless ``dv/mutants/waivers.tsv`` names it with a reason,
and at most two may be waived.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - rows
     - 51 (M01 to M66), 27 on control lines
   * - killed
     - 50
   * - proved equivalent
     - 1 (M56)
   * - waived
     - none
   * - wall time with two jobs
     - 210 s for all rows, against 183 s for M01 to M52 alone. M53 to M66
       alone take 51 s, most of it the proof of M56

.. list-table:: Tests that kill the rows
   :header-rows: 1
   :widths: 30 70

   * - test
     - rows
   * - ``unit_link_rx``
     - M48, M52, M63, M64, M65, M66
   * - ``unit_rx_fifo``
     - M47, M50
   * - ``unit_credit``
     - M20, M26
   * - ``unit_router``
     - M57, M58, M59, M60
   * - ``unit_engine``
     - M10, M19, M53, M54, M55
   * - ``unit_shift_random``
     - M31, M32, M33, M34, M61, M62
   * - ``unit_bist_random``
     - M35, M36, M37, M38
   * - ``unit_memctl_all``
     - M39 to M46
   * - ``link_noise_3``
     - M01, M07, M12, M15, M49
   * - ``link_random_fast``
     - M11, M14, M23, M25, M51
   * - ``link_token_mid``
     - M04
   * - ``link_model_c3``
     - M06
   * - ``link_lost_rack``
     - M17

M59 keeps the response merge from ever granting a waiting packet, and
``unit_router`` ends on its cycle watchdog. M64 keeps the Manchester receiver
from ever taking its late-drift phase correction. It survived ``unit_link_rx`` until the testbench ran its symbols, packets and
noise with edge jitter. It is now killed at +2% with jitter by a lost symbol
and a framing error, and ``link_random_jitter`` fails on it as well.

M56 sets the reset value of ``fetched_r`` in ``sbr_iae_resp`` to 1. Every use
of ``fetched_r`` is qualified by a non-empty response queue, and the queue is
empty during reset and in the first cycle after it, where ``fetched_r`` is
loaded with a read request that cannot be made. The mutant therefore agrees
with the design on every output from reset on, and no test can kill it.
``dv/mutants/proofs/M56.eqy`` proves this. Both sides start from the state
after one reset cycle, which a short simulation writes back as initial
values. ``fetched_r`` and ``count_r`` are left unmatched, so they fall in
one partition, which needs a sequential proof and gets it from PDR. The same
proof fails on M55, which changes the read request itself.

CI run
------

``.ci/run`` runs ``make lint``, ``make elab``, ``make test-coverage``,
``make mutants`` and ``make formal`` side by side on a clean checkout. It
fails when any of them fails, shows each log as its step ends, and prints the
summary line of the regression (``test: N passed, N failed``).

``make test-coverage`` is ``make test`` and ``make coverage`` in one pass.
The open simulator builds each testbench once, with the coverage options and
the cover points of the test plan, and runs in that build every entry that
either target runs there, so the chain tests of ``make coverage`` as well.
The second simulator runs the entries of ``make test``. A run of the open
simulator that writes no coverage data fails, and the coverage report is
made from the data when every run is done. The summary line counts the runs
of both simulators. ``make test`` and ``make coverage`` alone run as before.

All steps take their jobs from one make jobserver with one slot per core
(``CI_JOBS`` sets another count). A step holds one slot of its own and takes
a token from the jobserver for every further job, and gives it back when the
job ends. The compiler runs of the open simulator's builds, the proof jobs of
``make formal`` and the solvers of SymbiYosys read the jobserver from
``MAKEFLAGS`` and take their tokens from it too, and the second simulator's
driver runs each test on one thread, so the machine runs as many jobs as it
has cores. Run alone, the runner sets up a jobserver of its own with ``JOBS``
slots.

A full ``.ci/run`` on a clean clone of this tree took 1,648 s on eight
cores. Its 762 runs took 8,493 s of summed run time: the 129 chain runs of
the open simulator 6,224 s, its 240 other runs 726 s, and the 393 runs of the
second simulator 1,543 s. Its 62 builds took 2,463 s, the chain testbench's
coverage build 387 s of it. A chain run of the open simulator takes about five
times as long as one of the second simulator, so those runs set the length of
the run. The two runs of release 1.1, with 514 runs, took 2,194 s and 2,253 s,
and its chain testbench's coverage build 495 s. The scheduling of the run has
not changed since.

The runner starts the longest path to the end first. A build counts its own
time and that of the longest run that waits for it, and a run its own time.
The chain testbench's build in the open simulator therefore starts first, and
its runs start as soon as it is done, the longest first. Mutants start
longest first by their own time or by their test's time in the second
simulator. The times are those that the last run recorded in
``build/test/times.tsv``, ``build/coverage/times.tsv`` and
``build/mutants/times.tsv``. On a clean checkout they are those of
``dv/tests/run_times.tsv``, which ``make run-times`` writes from these files
after a full run. A run missing there takes its time under the other
simulator, or else that of the longest known run of its testbench. A build
missing there takes a time from the size of its sources.

The open simulator compiles the model of a testbench at ``-O1`` where the
runner's ``--optimize`` names its top or file list (``tb_chain`` and
``dv/unit/link_port/files.f``), and without optimization otherwise. At
``-O1`` the chain testbench builds in half the CPU time of the compiler
level that the open simulator takes by default (``-Os``), and its runs take
the same time. A unit testbench builds two to three times faster without
optimization, and its runs, which take seconds, take two to four times as
long. The chain and link port testbenches keep an optimized model, because
their runs would lose more than the build gains. The figures below are CPU
times of single builds and runs with ``JOBS=2`` on a shared machine, taken
with ``/usr/bin/time`` around ``dv/sim/verilator.sh build`` and ``run``. The
``-Os`` runs of the chain tests ran two at a time under a heavier load than
the ``-O1`` runs.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - build or run
     - ``-Os``
     - ``-O1``
     - no optimization
   * - build of ``tb_chain`` with coverage
     - 2,517 s
     - 1,300 s
     - not measured
   * - ``chain_reg_read``, ``chain_mem_boot_three``,
       ``chain_lbist_signature``, ``chain_ping`` in that build
     - 66.6 s, 29.8 s, 79.0 s, 10.3 s
     - 66.1 s, 27.6 s, 77.4 s, 12.4 s
     - not measured
   * - build of ``tb_engine`` (``dv/unit/engine/engine.f``)
     - 299 s
     - 209 s
     - 97 s
   * - run of ``+test=tb_engine``, seed 21
     - 0.8 s
     - 0.7 s
     - 1.6 s
   * - build of ``tb_lbist_32``
     - 166 s
     - 183 s
     - 89 s
   * - ``unit_lbist_random_1``
     - 1.0 s
     - 1.0 s
     - 3.7 s
   * - build of ``tb_sbr_link_port`` (``dv/unit/link_port/files.f``)
     - 248 s
     - not measured
     - 79 s
   * - ``link_random_same``, ``link_noise_1``, ``link_perf_fast``
     - 8.3 s, 8.0 s, 4.3 s
     - not measured
     - 20.6 s, 22.5 s, 11.0 s

The proofs no longer wait for the simulations. They were held back while
each step started one job per core, to keep the simulations clear of their
wall-clock limits. The cycle watchdogs are unchanged, and so is the
wall-clock limit of 600 s for a run of ``make test`` or a mutant. The limit
of a run of ``make coverage`` that ``make test`` does not make is 1,800 s,
because ``chain_scan_lb3_hub2`` took 888 s of its former 900 s in the open
simulator's coverage build during a full ``.ci/run``. A wall-clock limit only
guards the run against a hang; the test's own limit is its cycle watchdog.
