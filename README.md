# Huntite-TL

Huntite-TL is the transaction layer of a PCIe Gen5 x4 endpoint with one
function on VC0, written in SystemVerilog for an NVMe flash controller. It sits
between the data link layer and the controller's DMA engines and register file.
The datapath is 512 bits wide at 425 MHz, with up to two TLP starts per beat in
each direction, 256 read tags over a 32 KB completion log, and splits at MPS,
MRRS, 4 KB and the read completion boundary while the host changes those sizes
under traffic.

```
            +------------------------- hnt_top -------------------------+
 DLL Rx --->| rx_parse --+--> rx_fc ---> completer -------------------+  |--> target P / NP
            |  3 stages  |    P/NP bufs    |  (BAR, cfg, UR)          |  |<-- target response
            |  2 lanes   |    credits      +--> msg_err (rx msgs) ----|--|--> msg_rx
            |            +--> tag_cpl ---------------------------------|--|--> DMA read data
            |                 tags, 32 KB line log, 4-stream reader   |  |
 DLL Tx <---| tx_arb <--- P, NP, Cpl, Msg queues <--------------------+  |<-- DMA write
 wait   --->|  order, credits, DRR, 2 starts  <--- tx_req <-------------|<-- DMA read
 FC     <-->|                                 <--- msg_err <------------|<-- msg_tx
            | cfg_ctl: safe points, FLR, link down, acknowledge          |<-> cfg req/ack
            +-----------------------------------------------------------+
```

## Features

- DLL interface of 512 bits with two lanes, nullify and replay-buffer wait,
  and a credit path with InitFC, UpdateFC and credit-return requests.
- Receive parser: three-stage header pipeline over two straddled starts, with
  the malformed checks (length, MPS, 4 KB crossing, byte enables, reserved
  types), BAR hit on three 64-bit BARs, Unsupported Request, poisoned and
  discard classification, and digest stripping.
- Receive buffers: posted and non-posted header FIFOs and a posted data ring
  written by a DW-dense append writer with rollback. Credits return as data
  leaves, also for dropped TLPs, and a TLP without credit is a Receiver
  Overflow.
- Completer: separate posted and non-posted target channels, up to eight
  reads outstanding, completions split at RCB and MPS with exact Byte Count
  and Lower Address, UR completions, cancelled contexts across resets, and
  answered requests completed through an FLR.
- Transmit requests: DMA writes and reads of 1 byte to 64 KB at any address,
  split at MPS, MRRS and 4 KB, with a two-stage realignment shifter. Reads and
  application messages are ordered behind the write TLPs whose data was
  accepted before them.
- Transmit arbiter: class queues with posted ordering stamps, credit gating
  with the modular rule, deficit round robin, and two TLP starts per beat (a
  second TLP chosen in the same cycle when the first fits one lane).
- Read tags: 256 tags (32 without extended tags), a completion check that
  forwards older in-flight completions of the same tag and compares with the
  requester ID each read was sent with, a 32 KB completion log stored and
  freed by 64-byte line, four read streams delivered in request order, and
  completion timeout with quarantine of retired tags.
- Configuration control with safe points for every field, Bus Master Enable
  drain, function-level reset and link down.
- Error events, header log and ERR_COR/ERR_NONFATAL/ERR_FATAL messages, and
  message queues in both directions.

The ports and their rules are specified in `doc/interface.rst`, the units in
`doc/architecture.rst`. Software sees the block through `sw/hnt_regs.h`.

## Building and testing

The test command, run by CI, is

```
make ci
```

which runs `make lint` (Verilator `-Wall` and slang on the RTL and on the
macro build), `make elab` (the whole design read by synthesis with no latch,
loop, undriven or multiply driven net), `make formal` (the SymbiYosys proofs
of `doc/formal.rst`), `make mutants` (the mutant table of `doc/mutants.rst`)
and `make test` (every unit and top-level test in the simulator, each from a
random initial state, printing each measured figure). Tests listed in
`dv/known_failures.txt` still run and are reported, and do not fail the run.

Further targets, outside CI:

| Target | What it runs |
| --- | --- |
| `make coverage` | Line, branch and cover-point coverage of the whole suite under Verilator (`doc/coverage.rst`) |
| `make regress` | 100 seeds of the random churn test (`REGRESS_SEEDS`, `JOBS`), or of the test named by `REGRESS_TEST`, such as the long completion log mix `log_random_mix_long` |
| `make model` | The Murphi protocol models (`doc/protocol_models.rst`) |
| `make synth` | Synthesis and timing of the whole design at the slow corner |
| `make pnr` | Layout of each unit under the OpenROAD flow scripts, with equivalence checks (`doc/implementation.rst`) |
| `make gatesim` | Gate-level tests on the synthesized netlist |
| `make vectors` | Regenerates the cocotbext-pcie header vectors |

Every unit is laid out from one flow configuration, `syn/layout/config.mk`,
and one constraint file, `syn/hnt_top.sdc`. The tools behind each step and
their versions are listed in `tools/README.rst`.

## Measured results

Figures from the simulator (`make test`) unless stated, at commit `f719bfd`
of the design. The requirement is in the third column.

| Result | Measured | Target | Make target (test) |
| --- | --- | --- | --- |
| Transmit payload, 4 KB writes at MPS 256 from every start byte 0 to 63 | 51.0 bytes/cycle | at least 40 | `make test` (`tx_throughput`) |
| Receive payload, 64-byte completions of aligned reads, two starts per beat, in order | 42.7 bytes/cycle | at least 40 | `make test` (`rx_throughput`) |
| Receive payload, same, random tag order | 45.2 bytes/cycle | at least 40 | `make test` (`rx_throughput`) |
| Completion log alone, 4 KB reads completed in any order | 40.0 bytes/cycle, varies by a few tenths | at least 40 | `make test` (`tag_cpl_throughput_any_order`), known issue |
| Short TLPs per transmit beat, queued reads and 1-DW completions released together | 1.39 per beat | none given (two starts per beat) | `make test` (`ab4_two_starts`) |
| BAR read latency, last receive beat to first completion beat, less the target's own latency | 9 cycles | at most 10 | `make test` (`bar_latency`) |
| Worst configuration acknowledge under full traffic | 72 cycles | at most 512 | `make test` (`reconfig_latency`, `reconfig_latency_ample`) |
| Random churn regression (configuration changes, FLR, link down, replay waits, nullified TLPs, late credits) | 100 seeds, 100 passed | every seed passes | `make regress` |
| Mutants | 30 rows: 26 killed, 3 proved equivalent, 1 survivor waived (m05) | every row killed or proved equivalent, at most two waived | `make mutants` |
| Line and branch coverage of the RTL | 99.4 % of lines, 97.3 % of branches, all 26 cover points hit, from 163 passing tests (the two NR-1 tests excluded as known failures) | 90 % | `make coverage` |
| Formal proofs | every task passes; the append writer, the class arbiter and the tag table proved by induction, the arbiter's order and credit proofs bounded at 9 and 8 steps, the request unit's at 17 | no failure | `make formal` (`doc/formal.rst`) |
| Synthesis at 425 MHz, ASAP7 slow corner, worst setup slack | -256.3 ps, 94 failing endpoints (worst in the arbiter) | no negative slack | `make synth`, missed |
| Synthesis size | 482,833 cells, 50 macros, 102,278 um2 | none | `make synth` |
| Layout of each unit at both corners | every unit routed with no router DRC violation and no negative setup or hold slack at WC and BC, synthesized and routed netlists proved equal to the RTL; `hnt_tag_cpl` at `f719bfd` (worst WC setup +45.6 ps, BC hold +4.7 ps), the other seven units at `38af4dc` | no DRC, no negative slack | `make pnr` (`doc/implementation.rst`) |
| Gate-level tests on the synthesized netlist at commit `38af4dc` | reset from X, `dma_read_loop`, `bar_rw`, `dma_write` pass | pass | `make gatesim` |
| Murphi tag protocol model | 290,048 states, no error | no error | `make model` |
| Murphi completion check pipeline model | 23,122 states, no error | no error | `make model` |
| Murphi completion log line model | 286,528 states, no error | no error | `make model` |
| Murphi completion log bank model | 5,699,920 states, no error | no error | `make model` |

## Known issues

Each line gives the issue and its reason. Tests named here stay in the suite
and are listed in `dv/known_failures.txt`.

- The completion log alone reaches 40 bytes per cycle, within a few tenths
  either way as the stimulus timing shifts (39.7 to 40.5 seen), for 4 KB
  reads completed in any order, against at least 40
  (`tag_cpl_throughput_any_order`). The link stays busy for the whole run,
  but finished reads held behind the last one to complete drain after it,
  one beat a cycle, and the order within a stream cannot change. At the top
  level the receive target is met in order and in random tag order
  (`rx_throughput`).
- Synthesis misses 425 MHz by 256.3 ps on 94 endpoints (`make synth`),
  nearly all in the arbiter's choice of a second TLP per cycle (from the NP
  queue's hold count to its read pointer and the grant FIFO), and 10.1 ps in
  the receive buffers (free credit count to the append writer). Five rounds
  of RTL changes in the arbiter gave a best of -109.9 ps for that unit, and
  the other receive paths, the request unit, the tag unit and the completer
  now meet the clock.
- Layout (`make pnr`) has not run all eight units on one commit. Seven units
  met every goal at `38af4dc` and were not laid out again after the last
  changes. `hnt_tag_cpl` ended with 725 router DRC violations at `38af4dc`,
  and met every goal at `f719bfd` with a lower utilization and a wider macro
  halo (its margins are thin, +45.6 ps of setup at WC and +4.7 ps of hold at
  BC). Units are timed with 30 % port budgets, so paths between units are
  timed only by `make synth`, which misses the clock.
- The gate-level random test (`gate_random_mixed_s11`) was not run to its end.
  The netlist simulates at about one cycle per second, so it would need about
  six hours.
- `make coverage` runs outside CI, because it would more than double the CI
  time: the run at `f719bfd` took 24 minutes with `JOBS=4`, most of it
  building the top-level testbench without optimization. Its figures are
  those above, and it passed.
- The arbiter and request unit proofs are bounded (depths 8 and 9 for the
  arbiter, 17 for the request unit), and no progress property is proved. The
  order proof of the request unit has no function reset or configuration
  change.
- The arbiter never pairs a posted write with a message in one beat, and the
  posted queue reads one beat per cycle, so two short posted TLPs pair only
  from prefetched beats.
- The message unit relies on the Msg queue keeping its ready high while a
  taken message waits for its release. An assertion checks this in
  simulation only.
- The FLR acknowledge waits until the completions of answered requests are
  queued, so completion credits withheld by the link partner can delay it
  past 512 cycles. The requirement counts with credits flowing, and no test
  measures the withheld case.
- The design grew to about 483,000 cells. A third of the gates are in the
  completion log's line store, which drains up to four lines a cycle.
