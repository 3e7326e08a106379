# Huntite-TL

Huntite-TL is the transaction layer of a PCIe Gen5 x4 endpoint with one
function on VC0, written in SystemVerilog for an NVMe flash controller. It sits
between the data link layer and the controller's DMA engines and register file.
The datapath is 512 bits wide at 425 MHz, with up to two TLP starts per beat in
each direction, 256 read tags over a 32 KB completion log, and splits at MPS,
MRRS, 4 KB and the read completion boundary while the host changes those sizes
under traffic.

This is release 1.0 of the block, with three misses listed in the known
issues after at least two attempts each: the clock in synthesis (by
15.0 ps on two endpoints), the layout of the completion log unit (by
15.9 ps of setup on two port paths), and the completion log's own figure
for reads completed in any order, which sits at 40 bytes per cycle within
a few tenths either way. The requirements ask a release to pass the
layout of every unit, and `hnt_tag_cpl` does not yet.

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
  freed by 64-byte line (reads are granted only while their lines can be
  placed at the full receive rate, so the receive side never stalls and no
  line is lost), four read streams delivered in request order, and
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

which runs, one after another, `make lint` (Verilator `-Wall` and slang on
the RTL and on the macro build), `make elab` (the whole design read by
synthesis with no latch, loop, undriven or multiply driven net), `make formal`
(the SymbiYosys proofs of `doc/formal.rst`), `make mutants` (the mutant table
of `doc/mutants.rst`) and `make test` (every unit and top-level test in the
simulator, each from a random initial state, printing each measured figure),
and prints the time of each. Tests listed in `dv/known_failures.txt` still
run and are reported, and do not fail the run. The test lists include three
seeds of the random churn test. `make ci CI_COVERAGE=1` also runs
`make coverage` beside the other targets.

Further targets, outside CI:

| Target | What it runs |
| --- | --- |
| `make coverage` | Line, branch and cover-point coverage of the whole suite under Verilator (`doc/coverage.rst`) |
| `make regress` | 100 seeds of the random churn test (`REGRESS_SEEDS`, `JOBS`), or of the test named by `REGRESS_TEST`, such as the long completion log mix `log_random_mix_long` |
| `make regress-tx` | Long variants of the transmit stress tests (`dv/regress/tx_long.txt`) |
| `make model` | The Murphi protocol models (`doc/protocol_models.rst`) |
| `make synth` | Synthesis and timing of the whole design at the slow corner |
| `make pnr` | Layout of each unit under the OpenROAD flow scripts, with equivalence checks (`doc/implementation.rst`) |
| `make gatesim` | Gate-level tests on the synthesized netlist |
| `make rtl-equiv` | Equivalence of a reworked module with the netlist of its earlier version |
| `make vectors` | Regenerates the cocotbext-pcie header vectors |

Every unit is laid out from one flow configuration, `syn/layout/config.mk`,
and one constraint file, `syn/hnt_top.sdc`. The tools behind each step and
their versions are listed in `tools/README.rst`.

## Measured results

Figures from the simulator (`make test`, in the CI run on a clean clone at
commit `cef0611`) unless stated. The RTL has not changed since `f832a6b`.
The requirement is in the third column.

| Result | Measured | Target | Make target (test) |
| --- | --- | --- | --- |
| Transmit payload, 4 KB writes at MPS 256 from every start byte 0 to 63 | 51.0 bytes/cycle | at least 40 | `make test` (`tx_throughput`) |
| Receive payload, 64-byte completions of aligned reads, two starts per beat, in order | 42.7 bytes/cycle | at least 40 | `make test` (`rx_throughput`) |
| Receive payload, same, random tag order | 45.2 bytes/cycle | at least 40 | `make test` (`rx_throughput`) |
| Completion log alone, 4 KB reads completed in any order | 40.0 bytes/cycle in this run, 39.7 to 40.5 seen as the stimulus timing shifts | at least 40 | `make test` (`tag_cpl_throughput_any_order`), known issue |
| Short TLPs per transmit beat, queued reads and 1-DW completions released together | 1.39 per beat | none given (two starts per beat) | `make test` (`ab4_two_starts`) |
| BAR read latency, last receive beat to first completion beat, less the target's own latency | 9 cycles | at most 10 | `make test` (`bar_latency`) |
| Worst configuration acknowledge under full traffic | 80 cycles | at most 512 | `make test` (`tx_reconfig_under_load`; `reconfig_latency` 72) |
| Whole suite | 184 passed, 0 failed, no listed known failure failed | every test passes | `make test` |
| CI on a clean clone with an empty HOME | passed in 788 s at `e98a07c` on a quiet 8-core machine (lint 13 s, elab 1 s, formal 263 s, mutants 387 s, test 124 s), and in 1,032 s at `cef0611` under a load of about 20 | about 15 minutes | `.ci/run` |
| Random churn regression (configuration changes, FLR, link down, replay waits, nullified TLPs, late credits) | 100 seeds, 100 passed, at `cef0611` | every seed passes | `make regress` |
| Mutants | 30 rows: 26 killed, 3 proved equivalent (m17, m31, m33), 1 survivor waived (m05) | every row killed or proved equivalent, at most two waived | `make mutants` |
| Line and branch coverage of the RTL | 99.4 % of lines (3,445 of 3,466), 97.2 % of branches (1,464 of 1,506), all 26 cover points hit, from all 184 tests, at `1b39298` | 90 % | `make coverage` |
| Formal proofs | every task passes; the append writer, the class arbiter and the tag table proved by induction, the arbiter's order and credit proofs bounded at 9 and 8 steps, the request unit's at 17 | no failure | `make formal` (`doc/formal.rst`) |
| Synthesis at 425 MHz, ASAP7 slow corner, worst setup slack | -15.0 ps on 2 endpoints (in the completion log), estimate after buffering and sizing +1.2 ps, at `f832a6b` | no negative slack | `make synth`, missed |
| Synthesis size | 482,193 cells, 50 macros, 102,287 um2 | none | `make synth` |
| Layout of each unit at both corners | seven units routed with no router DRC violation and no negative setup or hold slack at WC and BC, synthesized and routed netlists proved equal to the RTL, each on RTL and settings equal to the release (five at `30f8855`, `hnt_tx_req` at `69759b9`, `hnt_tx_arb` at `5084484`); `hnt_tag_cpl` at `b1d9d1f`, best of three attempts: no router violation, but -15.9 ps of setup at WC on two port paths | no DRC, no negative slack | `make pnr` (`doc/implementation.rst`) |
| Gate-level tests on the synthesized netlist | at `f832a6b`: reset from X and `dma_read_loop` pass; at `30f8855`: `gate_random_short_s11` (40 random steps) passes | pass | `make gatesim` |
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
- Synthesis misses 425 MHz by 15.0 ps on 2 endpoints (`make synth`), from
  the completion log's write buffer head to its per-bank free counts (39
  levels), with +1.2 ps estimated after buffering and sizing. Every other
  unit now meets the clock, the arbiter with +67.5 ps after its queues
  gained a register for the count of waiting beats. A parallel lookup of the
  buffer's tag state, tried on that path, made it worse (-216.4 ps) and was
  dropped.
- The layout of `hnt_tag_cpl` misses its goals (`make pnr`). With the
  release RTL the router left 291 violations on M4 at a core of 30%, and
  369 at 24%. At 30% with a placement density of 0.45 it routed with no
  violation, and both equivalence checks pass, but two
  registers of the completion check (`u_check.lane_q`, fed from the unit's
  `seg_i` port with 30 % of the period as input delay) miss setup at the
  slow corner by 15.9 ps. The other seven units meet every goal, unit by
  unit on commits whose RTL and settings are those of the release
  (`doc/implementation.rst`). Units are timed with 30 % port budgets, so
  paths between units are timed only by `make synth`.
- The gate-level random test (`gate_random_mixed_s11`) needs about six
  hours on the netlist, past its hour, and ends at its time-out. Its short
  variant `gate_random_short_s11` passed on the netlist of `30f8855` but was
  not run again on the release netlist.
- `make coverage` runs outside CI. With coverage beside the other targets,
  CI could not be shown to finish in about 15 minutes on the shared machine,
  so it runs on the release commit (it took 559 s there on a quiet machine, while CI alone took 1,032 s under a load of about 20).
- The arbiter's split into `hnt_tx_arb_out` and `hnt_tx_arb_drain` was not
  proved equivalent to the arbiter before it: equivalence checking gave no
  answer within 1,800 s, nor did the open tools. It rests on the unit and
  top-level tests, the mutants and the proofs. The split of the write engine
  was proved equal to its earlier RTL by the open tools (`doc/formal.rst`).
- The arbiter and request unit proofs are bounded (depths 8 and 9 for the
  arbiter, 17 for the request unit), and no progress property is proved. The
  order proof of the request unit has no function reset or configuration
  change.
- The completion log's write buffer is argued to hold at most 11 of its 16
  lines, and an assertion checks that it never overflows. The Murphi model
  of the bank rule runs at three banks of two lines, and the rule's closed
  form for the three fullest banks is checked by an assertion in simulation
  rather than by the model. The rule's lag on releases lowered the random tag
  order receive figure from 46.8 to 45.2 bytes per cycle.
- Read data has one ready for the four streams, so the application cannot
  hold one stream while reading another. Streams are independent in order
  only (no stream waits for another's completions).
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
- The design is about 482,000 cells. A third of the gates are in the
  completion log's line store, which drains up to four lines a cycle.
