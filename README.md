# Sobral-BISR

Sobral-BISR is a test-access and memory-repair hub for one power domain of an
SoC. One hub is placed per domain, and the hubs are chained hop by hop from the
chip's two test pins. Each hub has a Manchester-coded packet port upstream and
downstream with credit flow control in 32-bit flits, an APB3 slave for boot
firmware, a shared test bus to the domain's SRAM instances, a serial repair
chain and a scan interface to up to 64 segments.

```
              +----------------------------- sbr_top -----------------------------+
 i_up_rx ---->| up port rx --> buffer --> router ---------------> dn port tx      |----> o_dn_tx
 o_up_tx <----| up port tx <-- response merge <-- buffer <------- dn port rx      |<---- i_dn_rx
              |                    ^                |                             |
              |                    |                v                             |
              |            response builder <-- command engine <--> registers <---+---- APB
              |                                                                   |
              |   not built yet: commit engine, march BIST, repair, sequencer     |
              +-------------------------------------------------------------------+
```

The interface, the packet format and the register map are specified in
`doc/interface.rst`. The register header for software is `sw/sbr_regs.h`.

## Features

Built and tested in this release:

- Two identical link ports: 8x oversampling Manchester decoder and encoder,
  control symbols with even-parity code words, CRC-16 check and append, stomp
  and abort of bad packets, a four-flit receive buffer, credit counting with
  periodic and error-driven resync, and the XOFF stop lease.
- Router with hop-count decrement, cut-through forwarding and NO_ROUTE for a
  downstream port that is down or missing.
- Packet-level round-robin merge of local and forwarded responses.
- Command engine for PING, REG_READ and REG_WRITE with the sequence and replay
  rule, one response per good packet in command order.
- Register file shared by packets and APB, with the full register map.

Not built yet: the shift commands and commit engine, the march BIST engine,
the repair allocator and chain, and the boot and power sequencer. Their
outputs are driven inactive in `sbr_top` (see the known issues).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, and the file list `sbr_top.f` |
| `dv/` | testbenches, bus-functional models, reference model, protocol models, mutant table |
| `doc/` | specification, design review, protocol model notes |
| `syn/` | timing constraints |
| `sw/` | register header |
| `tools/` | everything that drives the synthesis, simulation and equivalence tools; see `tools/README.rst` |

## Running

The test command is `bash .ci/run`, which runs `make lint`, `make elab`,
`make mutants` and `make test` and fails if any of them fails or a tool is
missing. It needs Verilator, slang, Python 3 and the tools listed in
`tools/README.rst`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the three shipped builds |
| `make elab` | structural check of the default build: no latch, loop, undriven or multiply driven net |
| `make test` | every test of `dv/tests/cases/regression.list` under both simulators |
| `make synth` | synthesis of the default build at the slow ASAP7 corner, 2,083 ps |
| `make mutants` | each row of `dv/mutants/mutants.tsv` applied to a copy of `rtl/` and run against its test |
| `make coverage` | line and branch coverage of `rtl/` over the regression (outside CI) |
| `make formal` | the SymbiYosys proofs of `dv/formal` (outside CI) |
| `make model` | the Murphi models of `dv/murphi` (outside CI, needs the Debian package rumur) |

## Measured results

Figures of this release, each from the make target named. The march BIST,
repair, sequencer and commit engine are not built, so the synthesis figures
cover only the units listed under Features, and the boot and shift targets are
not measured yet.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cells, default build | under 12,000 | 5,310 (partial build) | `make synth` |
| flip-flops, default build | under 1,600 | 1,161 (partial build) | `make synth` |
| setup slack at 2,083 ps, slow corner | 0 or more | 70 ps, estimated before layout | `make synth` |
| link busy after the first flit lands, back-to-back 10-flit packets, one hop, +2% and -2% offset | 95% or more over three hops for a 4,096-bit shift | 100.0% and 100.0% on one hop | `make test` (`link_perf_fast`, `link_perf_slow`) |
| credit round trip, mean and range | under two flit times (512 cycles) | 358 (327 to 389) at +2%, 360 (329 to 393) at -2% | `make test` (`link_perf_fast`, `link_perf_slow`) |
| REG_READ latency from the first START bit to the last END bit | none set | 1,578 cycles through one hop, 2,232 through two, 3,002 through three | `make test` (`chain_latency`) |
| half-bit flips at 1 in 10,000 on the tester's wires | no corrupted command executes, none twice | held on three seeds, final sequence state equal to the model | `make test` (`chain_noise_1` to `chain_noise_3`) |
| boot repair of 8 x 2,048 x 32 | 174,032 cycles | not measured | none yet |
| mutants killed | all 30, at most two waived | 30 of 30, none waived | `make mutants` |

`make test` runs 66 tests under each simulator (132 runs), and `.ci/run` takes about eight minutes
on eight cores.

## Known issues

| issue | reason |
| --- | --- |
| SHIFT_LOAD, SHIFT_COMMIT and SHIFT_READ answer BAD_OPCODE | the commit engine and staging RAM are not built |
| `o_mem_ready` and `o_wake_ack` stay low; test bus, repair chain and segment outputs are tied low; LIVE and SEQ_STATUS read their idle values | the march BIST, repair allocator and chain, and sequencer are not built |
| boot time, link busy through three hops during a 4,096-bit shift, and credit restoration within one resync interval at the chain level are not measured | they need the units above; the link-level figures above stand in until then |
| 439 flip-flops are left for the units not built, against about 354 estimated by the architecture | the margin is thin; the link ports are 95 over their estimate |
| the worst synthesis path starts at `i_rst_n`, 70 ps of slack | valid and ready are gated by the reset so that no port accepts a transfer in the first cycle of reset |
| the formal proof of the credit counter is bounded to 16 steps, and the Murphi credit model uses a two-flit buffer | full proofs did not finish; see `doc/formal.rst` and `doc/protocol_models.rst` |
| coverage and formal runs are not yet part of CI | they join once every unit runs at the top level; `make coverage` and `make formal` run them |
| Verilator starts every test from random register contents and the second simulator from unknown values; the second simulator is not run from a random two-state start | the random start is covered by Verilator only |
