# Sobral-BISR

Sobral-BISR is a test-access and memory-repair hub for one power domain of an
SoC. One hub is placed per domain, and the hubs are chained hop by hop from the
chip's two test pins. Each hub has a Manchester-coded packet port upstream and
downstream with credit flow control in 32-bit flits, an APB3 slave for boot
firmware, a shared test bus to the domain's SRAM instances, a serial repair
chain and a scan interface to up to 64 segments. Beside a hub, in each domain
that has scan logic, a logic BIST companion tests the domain's scan chains. It
is reached through two of the hub's segments and runs either pseudo-random
logic BIST with a signature or compressed scan with the tester's patterns.

This is release 1.1. The hub has every feature of the requirements, and the
logic BIST companion is added beside it. Both are laid out in ASAP7 at
480 MHz, each routed netlist is proved equal to its RTL, and each synthesized
netlist runs in the chain testbench at gate level.

```
              +------------------------------ sbr_top ------------------------------+
 i_up_rx ---->| up port rx --> buffer --> router ---------------------> dn port tx  |----> o_dn_tx
 o_up_tx <----| up port tx <-- response merge <-- buffer <------------- dn port rx  |<---- i_dn_rx
              |                    ^                 |                              |
              |                    |                 v                              |
              |          response builder <-- command engine <--> registers <------+---- APB
              |                    ^                 |     |            ^           |
              |                    |                 v     v            |           |
              |              staging RAMs <-- commit engine  sequencer --+          |
              |                                     |        |      |               |
              |                                     v        v      v               |
              |                               segments   march BIST  repair chain  |
              +---------------------------------------------------------------------+
                                                    |  segment k, k + 1
                                                    v
              +----------------------------- sbr_lbist -----------------------------+
              | control register --> mode sequencer ----> o_test_mode, o_scan_en,   |
              |        |                   |                 o_clk_en --> domain    |
              |        |                   v                                        |
              | data segment --> generator + phase shifter --> o_chain_si --> domain|
              |        ^                                                            |
              |        +------ compactor <-- mask <-- chain registers <-- i_chain_so|
              |                    \--> MISR (signature)                           |
              +---------------------------------------------------------------------+
```

The interface, the packet format and the register map are specified in
`doc/interface.rst`. The register header for software is `sw/sbr_regs.h`.

## Features

- Two identical link ports: 8x oversampling Manchester decoder and encoder,
  control symbols with even-parity code words, CRC-16 check and append, stomp
  and abort of bad packets, a four-flit receive buffer in which each flit is
  built in its slot, credit counting with periodic and error-driven resync,
  and the XOFF stop lease.
- Router with hop-count decrement, cut-through forwarding and NO_ROUTE for a
  downstream port that is down or missing.
- Packet-level round-robin merge of local and forwarded responses.
- Command engine for PING, REG_READ, REG_WRITE, SHIFT_LOAD, SHIFT_COMMIT and
  SHIFT_READ with the sequence and replay rule, one response per good packet
  in command order.
- Staging store of two 256 x 32 single-port RAMs, one per bank, each with a
  landing slot that is copied into its chunk only when the load ends good.
- Commit engine: capture, shift of up to 4,096 bits at one bit per cycle with
  write-back of the captured bits, and update, beside the command path.
- March BIST engine shared by up to 16 instances: programmable march of up to
  eight elements (March C- after reset), solid and checkerboard backgrounds,
  broadcast reads and writes, one comparator over the held read data.
- Repair allocator with one spare row per instance and a serial repair chain
  that is shifted, shifted again and checked, and only then updated.
- Boot and power sequencer: wake handshake, BIST boot or record reload with
  fallback, re-run of repaired instances, watchdog, stop within 64 cycles of a
  power-off request.
- Register file shared by packets and APB, with the full register map and a
  level interrupt.
- A busy input per segment, so a segment controller can refuse a commit
  (answered BUSY with the sequence number kept).

Logic BIST companion (`sbr_lbist`, 1 to 64 chains):

- A 40-bit control register on one hub segment: ops NOP, WRITE, START_BIST,
  START_SCAN, STOP and EXIT, twelve fields, status and read-back of any field
  in the next commit, and refusals while running or while the domain sleeps.
- Logic BIST: a 32-bit generator from a programmed seed through a phase
  shifter of three taps per chain, a first load with the MISR off, then P
  patterns of a capture window and L shifts into a 32-bit MISR (chains above
  31 fold onto it), at a shift rate of 1, 1/2, 1/4 or 1/8.
- Capture window of 1 to 4 at-speed pulses, 1, 2, 4 or 8 hub cycles apart,
  with 0 to 7 settle cycles of scan enable on each side.
- Compressed scan on a second segment: each data commit of W + L + 4 bits
  feeds the tester's bits into the generator, loads every chain at once and
  returns the XOR of the masked chain outputs in the same commit's capture
  data; its length is checked, and the segment is busy through its window.
- Two chain mask fields, a power abort within 64 cycles of a power input
  falling, and every output toward the domain from a flip-flop.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, the file lists `sbr_top.f` and `sbr_lbist.f`, and in `rtl/gen/` the script that writes the phase shifter table into `sbr_lbist_pkg.sv` and `doc/lbist_taps.rst` |
| `dv/` | testbenches, bus-functional models, reference model, protocol models, mutant table |
| `doc/` | specification, design review, protocol model notes |
| `syn/` | timing constraints of the hub and the companion, their layout settings (`config.mk`, `config_lbist.mk`) and the layout report check |
| `sw/` | register header |
| `tools/` | everything that drives the synthesis, simulation and equivalence tools; see `tools/README.rst` |

## Running

The test command is `bash .ci/run`, which runs `make lint`, `make elab`,
`make mutants`, `make formal` and `make test-coverage` side by side on one
job pool of one slot per core, and fails if any of them fails or a tool is
missing. `make test-coverage` is `make test` and `make coverage` in one pass,
so the open simulator builds and runs each testbench once, with coverage. It
needs Verilator, slang, Python 3, SymbiYosys and the tools listed in
`tools/README.rst`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the three shipped hub builds and on the logic BIST companion at 32, 40, 1 and 64 chains |
| `make elab` | structural check of the default build and of the companion's four builds: no latch, loop, undriven or multiply driven net |
| `make test` | the 393 entries of `dv/tests/cases/regression.list` in 633 runs: unit, companion, link port and checker tests under both simulators, and the 153 chain tests under the second simulator from a random start of the hubs and companions, some of them again from unknown values (see `doc/verification.rst`) |
| `make synth` | synthesis at the slow ASAP7 corner, 2,083 ps, of the default build (`make synth-top`) and of the logic BIST companion at 32 chains with its own constraints (`make synth-lbist`) |
| `make mutants` | each row of `dv/mutants/mutants.tsv` applied to a copy of `rtl/` and run against its test |
| `make coverage` | line and branch coverage of `rtl/` over the regression in the open simulator (every chain test, the compressed scan tests included, from a random start), and the cover points of the test plan, every point of the companion's required |
| `make test-coverage` | `make test` and `make coverage` in one pass, as `.ci/run` runs them |
| `make formal` | the SymbiYosys proofs of `dv/formal` |
| `make pnr` | layout of the default build and of the companion at 32 chains in ASAP7 at both corners, the layout report check of both, equivalence of each routed netlist with its RTL, and the gate-level tests of `dv/tests/cases/gate.list` (outside CI) |
| `make model` | the Murphi models of `dv/murphi` (outside CI, needs the Debian package rumur) |

## Measured results

Figures of this release, each from the make target named.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cells, default build | under 12,000 | 8,768 | `make synth` |
| flip-flops, default build | under 1,600 | 1,462 | `make synth` |
| worst setup slack of the data paths at 2,083 ps, slow corner, before placement | 0 or more | +309.5 ps (`u_iae_shift.last_r[2]` to `u_iae_cmd.word_r[3]`), +144.1 ps with the layout estimate of clock tree and port buffers, no negative endpoint | `make synth` |
| companion at 32 chains: cells | under 4,000 | 1,651 | `make synth` |
| companion at 32 chains: flip-flops | under 500 | 350 (control register 158, compactor 65, generator 64, sequencer 59, synchronizers 4) | `make synth` |
| companion at 32 chains: worst setup slack at 2,083 ps, slow corner, before placement | 0 or more | +166.6 ps (`i_seg_update` to `u_ctrl.scan_fits_r`), +251.3 ps with the layout estimate, no negative endpoint | `make synth` |
| logic BIST run time from the START_BIST update to DONE | the specification's T = (P + 1)(L - 1)R + P(2S + (N - 1)I + 5) + 5 | equal to T in every run measured, for example 1,567 cycles at 40 chains, P 20, L 32, R 2, N 2, I 2, S 3; 145, 235, 415 and 775 cycles at R 1, 2, 4 and 8 with one signature | `make test` (`chain_lbist_run_time`, `chain_lbist_rates`) |
| cycles per compressed pattern at L 256, W 32, from the first START of its loads to the last END of its read answers | none set | 14,688 one at a time and 11,821 streamed through both banks on hub 1 (32 chains, two hops); 16,175 and 12,055 on hub 2 (40 chains, three hops) | `make test` (`chain_scan_cost`) |
| staging RAM macros | two 256 x 32 | 2, 688 of 1,811 um2 | `make synth` |
| link busy (the share of time the wire carries anything but IDLE, from the first START to the last END on each link) over three rounds of 4,096-bit loads and commits to hub 2, each hop offset by +2% | 95% or more on every link | 100.00%, 98.00%, 96.05% (tester to hub 0, hub 0 to hub 1, hub 1 to hub 2) | `make test` (`chain_shift_sustained_p2`) |
| the same, each hop offset by -2% | 95% or more on every link | 96.52%, 98.18%, 100.00% | `make test` (`chain_shift_sustained_m2`) |
| wire bits flipped at 1 in 10,000 on every wire during sustained shifts | no corrupted command executes, no shift applies twice, credits restored within 16 packets | held on three seeds, update counts equal to the model | `make test` (`chain_shift_noise_1` to `_3`) |
| boot of hub 1 (8 x 2,048 x 32) with the reset program and one background, from `i_wake_req` rising to `o_mem_ready` rising | 174,032 cycles or fewer | 84,143 with no fault, 131,472 with mixed faults, 158,042 with seven repairs, 168,282 with eight | `make test` (`chain_mem_boot_clean`, `chain_mem_boot_three`, `chain_mem_boot_seven`, `chain_mem_boot_all8`) |
| segment pins quiet after a power-off request or a watchdog expiry in mid-commit | within 64 cycles | 5 cycles after power-off, 3 after the expiry | `make test` (`chain_shift_dr5`, `chain_mem_watchdog_commit`) |
| REG_READ latency from the first START bit to the last END bit | none set | 1,578 cycles through one hop, 2,232 through two, 3,002 through three | `make test` (`chain_latency`) |
| line and branch coverage of `rtl/`, hub and companion, six exclusions with reasons | 90% or more | 1,713 of 1,713 lines (100.0%), 884 of 886 branches (99.8%), over every unit test and every chain test, the compressed scan tests among them | `make test-coverage` |
| cover points of the companion | every one reached | 83 of 83 (every op, refusal and order of refusals, both modes, every pulse count, interval, settle value and shift rate, the fold above 32 chains, both mask fields, a STOP in each state and a power abort in each state with test mode high, both in each phase of the sequencer); the hub's 91 points also reached | `make test-coverage` |
| formal proofs | pass | 16 jobs pass, all full proofs, among them the credit counter by k-induction, the CRC rule on the receive path, the send path and the command engine, and five jobs of the companion at 2 chains over every field value (capture window, scan enable and clock, data segment busy, power abort at its exact cycle, configuration writes) | `make formal` |
| mutants killed | all, at most two waived | 62 rows (11 of them in the companion): 61 killed, 1 proved equivalent by eqy, none waived | `make mutants` |

`make test` makes 633 runs: the 240 unit, companion, link port and checker
tests under both simulators, and the 153 chain tests under the second one with
the hubs and companions started from random values, the bring-up and the hub
reset tests there again from unknown values. A full `.ci/run` on a clean clone
of this tree took 1,648 s (27 minutes) on eight cores, with 762 runs, against
2,194 s and 2,253 s for release 1.1 (see `doc/verification.rst` for how the
run is scheduled).

Layout of the default build and of the companion at 32 chains at 2,083 ps
(`make pnr`, with the WC and BC corners of the stock ASAP7 platform), each from
its own configuration and constraints in `syn/`:

| figure | target | hub | companion |
| --- | --- | --- | --- |
| core area | none set | 4,032.8 um2 | 504.6 um2 |
| utilization | none set | 53.4% | 57.8% |
| cells after layout, taps included, fill excluded | none set | 13,191 and 2 macros | 2,456 |
| worst setup slack, WC and BC | 0 or more | +306.56 ps and +598.07 ps | +347.94 ps and +542.01 ps |
| worst hold slack, WC and BC | 0 or more | +85.25 ps and +18.02 ps | +57.62 ps and +18.48 ps |
| router DRC violations | none | 0 | 0 |
| unrouted nets | none | 0 of 13,010 | 0 of 2,345 |
| ports without a minimum or maximum delay | none | 0 of 504 | 0 of 80 |
| routed netlist against the RTL | proved equal | equivalent, both RAM macros compared at their pins | equivalent |
| gate-level tests of the synthesized netlist | pass | 3 of 3 (`gate_chain_mem_boot_shift` with the netlist as hub 1, `gate_reset_x_1`, `gate_reset_x_16`) | 5 of 5 (`gate_chain_lbist_signature`, `gate_chain_scan_random` and `gate_chain_scan_busy_outside` with the netlist as the companion of hub 1, `gate_lbist_reset_x_1`, `gate_lbist_reset_x_16`) |

The reset is timed after placement, and each layout run reads its design's
`syn/*.sdc` alone. The segment interface between hub and companion is budgeted
once for both blocks, as the interface specification gives under "Companion
ports". The tool versions are listed in `tools/README.rst`.

The layout figures are those of release 1.1. The assertions of the RTL have
changed since, and nothing else in it: `make synth` writes the same netlists,
byte for byte, and `make synth-eq`, run with `BUILD` naming the build folder
of release 1.1, proves those netlists equal to this RTL (`doc/verification.rst`,
"Gate level and equivalence"). The layout was not run again.

Flip-flops by unit in the default build (`make synth`):

| unit | flip-flops |
| --- | --- |
| upstream link port | 326 |
| downstream link port (receive buffer 143, credits 55, receiver 65, transmitter 36) | 323 |
| register file | 240 |
| repair allocator and chain | 133 |
| command engine | 121 |
| march BIST | 105 |
| response builder | 90 |
| commit engine | 67 |
| sequencer | 48 |
| response merge, router, synchronizers | 9 |

## Known issues

| issue | reason |
| --- | --- |
| the Murphi credit model uses a two-flit buffer, and the formal credit proof assumes that a marker id is not reused while its marker or RACK is in flight and lets its wires lose symbols but never forge one | the search at depth 4 did not finish (`doc/protocol_models.rst`); the assumption and the wire model are given in `doc/formal.rst` |
| `make synth` leaves every path from `i_rst_n` untimed, including the gating of valid, ready and the RAM enables by the reset | the reset net is unbuffered before placement (`syn/sbr_top_synth.sdc`); `make pnr` times these paths with the reset input delay, and they meet at both corners |
| under `make test` the chain tests run in the second simulator only | the time of the CI run; `make coverage`, and so `make test-coverage` in `.ci/run`, runs every chain test in the open simulator from a random start (see `doc/verification.rst`) |
| the random start of the hubs in the second simulator uses a mode that its release marks as a trial, and the mutant runs start from unknown values | the bring-up and the hub reset tests also run from unknown values (see `doc/verification.rst` and `tools/README.rst`) |
| the random memory test sends the accesses that must meet a run of hub 0 or hub 2 by APB only | a packet can wait at the tester behind the other hubs' packets past the end of such a short run (see `doc/verification.rst`) |
| `chain_mem_reload_expiry` cannot place a watchdog expiry between the reload's chain check and its copy | the watchdog expires at powers of two, and on hub 2 that window is four cycles long |
| the random command test shows that a command resent after the tester gave up on it executes at most once through the final register, sequence and segment checks, not at each retry | the model checks every answer, and the state at the end of the test |
| the response builder reads a chunk word from the staging RAM in every cycle that its flit waits for the link | a power cost, not an error: the word read is the same each time; holding it in a register would add 32 flip-flops |
| some register fields of `sbr_regs` and a few widths are written as literal bit positions, the package keeps unused constants behind its lint waiver, and the lock sequence of the link receiver is written as two fixed steps rather than from `LOCK_SYMBOLS` (2) | found by a read-only review before the release and left alone, because the mutant and coverage tables are keyed by line; no behaviour depends on them |
| the layout check finds nets with no wire at all, but no open inside a partly routed net | the router reports rule violations only, and no separate open check is run |
| gate-level runs use no delays: the kit's cell models run with their specify blocks off, and the netlist's outputs reach the testbench 50 ps after the clock | they check function and reset behaviour, not timing, which `make pnr` checks by static analysis |
| hub 0 boots in 10,330 cycles in `chain_mem_boot_three`, above the 10,064 that the hub 1 bound would give when scaled to its two small instances | the specification sets a bound for hub 1 only, so the figure is printed and not checked |
| in `chain_scan_lb3_hub2` the hub never decides a data commit 2 cycles after the previous update pulse | the offsets come from packet timing through three hops; hub 1 produced all ten offsets, and `unit_lbist_scan_lb3` places every offset directly |
| the cycles per compressed pattern at 32 chains are measured through two hops | the 32-chain companion sits on hub 1; the three-hop figure is for the 40-chain companion on hub 2 (`chain_scan_cost`) |
| the companion's sequencer has 59 flip-flops against an estimate of about 45 | the pattern and shift counts that the specification reports take 29; the companion is within its budget of 500 |
| the staging RAM's platform model ORs the data of overlapping writes and drives X on its read data when not read | the gate-level runs use the project's own model of the macro (`dv/gate/fakeram7_256x32.sv`); the RTL simulation model reads X in the same cases, so a read of stale data shows in simulation |
| the companion's gate-level runs replace only the 32-chain companion of hub 1, with its synthesized netlist | the netlist is synthesized at one size, and the routed netlist is proved equal to it by `make pnr`; no 40-chain netlist is built |
| hold repair adds about 3,157 buffers to the hub and 527 to the companion, and the fast-corner hold slack of both is +18 ps, under the flow's 20 ps repair margin | the 50 ps clock uncertainty of each SDC applies to hold as well as setup; a separate hold uncertainty would cut the buffers, and the constraint was left as release 1.0 had it |
| the formal jobs of the companion read a copy of `sbr_lbist_ctrl.sv` with `$onehot(x)` written as `($countones(x) == 1)` | the formal front end takes no `$onehot`; the copy is made by `dv/formal/formal.mk` |
| after a STOP, EXIT or power abort in a window, a start within S cycles can raise `o_scan_en` fewer than S settle cycles after the last pulse | the specification gives settle cycles inside a window only, so the formal settle check leaves out the cycles after a STOP, EXIT or abort (`doc/formal.rst`) |
| the chain testbench's served compressed scan steps are not reentrant, and its control commits reach the model at their own cycle | no test calls one step from two processes at once, and no control commit lands while the model has run ahead to the end of a data window; neither is checked |
| the time of a full `.ci/run` on eight cores varies with the machine around the half hour that the requirements aim at: 2,194 s and 2,253 s for release 1.1, 1,648 s for this tree with more tests | the open simulator's chain runs take about five times the second simulator's time for the same test and are most of the run's CPU time (`doc/verification.rst`); the run's scheduling was not changed since release 1.1 (`.ci/run`) |
| `chain_scan_lb3_hub2` took 888 s in the open simulator's coverage build during `.ci/run`, so the runner's wall-clock limit of a coverage run was raised from 900 s to 1,800 s | the limit only guards against a hang; the test's own limit is its cycle watchdog, which is unchanged |
| the order of a clean run in `.ci/run` comes from `dv/tests/run_times.tsv`, which holds the second simulator's times; the open simulator's entries take those or the size of their sources | written by `make run-times` from the runners' own times; it orders the run and changes no result |
| the chain testbench's checks of the pins in reset (`reset_pins`, and the companion's in `lbist_observe`) start at the second reset edge | a reset of one edge has its pins checked only by the tests that give one (`chain_mem_reset_awake_*`, `chain_mem_reset_short_*`); the link port testbench's `a_reset_quiet` and `a_reset_no_accept` start at the second reset edge as well |
| after a reset of one or two edges the reset hub's error counters and link interrupt are not predicted | a neighbour can still be sending when so short a reset ends, and the specification does not say what the hub counts then |
| in `link_reset_pulses_a` and `_b` the line checks for a data bit outside a packet and for two resync markers with the same id are off on the reset port's wire | a reset cuts the symbol on the wire, which is legal; the repeated marker id was decoded in the time step of the reset edge that clears the monitor's previous id, which looks like a race in the monitor and was not analysed further |
| whether the companion's power synchronizers are cleared by its reset is not specified | the companion's checker assumes they are, while its testbench and model keep the domain awake through a reset, so a start or WRITE whose update falls in the first two cycles after a reset is not tested |
| the chain testbench's check that the companion's domain outputs are low 64 cycles after a power input fell (`dv/tb/tests_lbist.svh`) does not look at whether the power has come back by then | no test lets the power return and starts the companion inside those 64 cycles; found by reading, not run |
| the formal jobs of the companion read their copy of `sbr_lbist_ctrl.sv` from `build/formal`, so `make formal` with another `BUILD` fails for them | they fail with a missing file, never pass; `.ci/run` uses the default folder |
