# Huntite

Huntite is a PCIe Gen5 x4 endpoint with one function on VC0, written in
SystemVerilog for an NVMe flash controller. This repository holds two of its
blocks, each usable alone: Huntite-TL, the transaction layer, and
Huntite-DLL, the data link layer. Both have a 512-bit datapath at 425 MHz
with up to two packet starts per beat in each direction, and Huntite-TL's DLL
ports connect to Huntite-DLL's TL ports by name.

## Huntite-TL

Huntite-TL is the transaction layer. It sits between the data link layer and
the controller's DMA engines and register file, with 256 read tags over a
32 KB completion log, and splits at MPS, MRRS, 4 KB and the read completion
boundary while the host changes those sizes under traffic.

Release 1.0 of the block was made with three misses. Both blocks now pass
`make synth` (run at `b178fe8`) and `make pnr` (run at `2c0372b`), whose RTL
is that of the present version, the whole of each synthesized and timed at
425 MHz and every unit of each laid out (see the measured results and the
known issues).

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

### Features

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

## Huntite-DLL

Huntite-DLL is the data link layer of the same endpoint. It sits between the
PHY's logical sub-block and a transaction layer, and its TL ports are
Huntite-TL's DLL ports with the same names and the directions reversed, so
the two tops connect port to port. It is usable alone and builds from its own
file list (`rtl/hnt_dll_top.f`), which shares only the common wrappers with
Huntite-TL. It adds sequence numbers and the LCRC, keeps a 16 KB replay
buffer with Ack/Nak and REPLAY_TIMER, checks received TLPs and schedules Acks
and Naks, forms and checks DLLPs, translates the partner's scaled credits to
the TL's limits, and runs the link states with the Data Link Feature
exchange.

```
            +----------------------------- hnt_dll_top -----------------------------+
 TL tx  --->| tx_frame --> lcrc --> replay (new-lane FIFO, 512-lane ring) ------+   |
 tx_wait <--|  seq, LCRC slot        Ack purge, replay, REPLAY_TIMER            |   |
            |                                       tx_mux (priority, DLLPs) <--+---|---> PHY tx (+ready)
 TL rx  <---| rx_check <-- lcrc <--------------------------------------------------|<--- PHY rx TLPs
 discard    |  seq check, cut-through, Ack/Nak due --> tx_mux                      |
 FC path <->| fc (InitFC, UpdateFC, scaled credits) <-- rx_dllp (CRC16, 8 slots) <--|<--- PHY rx DLLPs
            | ctl (link states, feature exchange, config)                           |<--> link up, retrain
            +-----------------------------------------------------------------------+
```

### Features

- TL ports equal to Huntite-TL's DLL ports: 512-bit beats in two lanes with
  two starts per beat, `tx_wait` as a register that depends on lane room
  alone inside an open TLP, nullify on the receive end lane, and the credit
  path with InitFC values, later limits and credit-update requests.
- Transmit framing: NEXT_TRANSMIT_SEQ, an LCRC slot after each TLP with the
  lane shift it causes, the TLP length for the PHY's STP token, consumed
  credits counted once per TLP.
- Parallel LCRC of two lanes a cycle, one instance per direction, in three
  stages (input register, tail move with the per-lane contribution, state
  fold) from generated constant tables.
- Replay buffer of 512 lanes (16 KB) in two banks of 256x256 one-port
  macros, each TLP let in when the buffer has room for its own lanes,
  records purged by Ack, replay on Nak or REPLAY_TIMER expiry at two
  lanes a cycle, ACKD_SEQ accepted as valid, Data Link Protocol Error for
  other numbers, REPLAY_NUM with the retrain request at rollover, the timer
  held in Recovery and held when the buffer empties.
- Transmit mux with the PCIe transmit priority, DLLPs formed with their CRC
  (Ack, Nak, InitFC1, InitFC2, UpdateFC, Data Link Feature), a DLLP and a TLP
  in one beat, PHY ready.
- Receive check: LCRC and sequence verdict per TLP, two TLP ends per beat,
  duplicates acknowledged at once, NAK_SCHEDULED, AckNak latency timer with
  Ack coalescing, cut-through to the TL with the LCRC removed and the drop
  decision on the end lane, and an open TLP closed at link down.
- Up to eight received DLLPs a cycle checked and decoded in wire order, with
  every Ack and Nak of a cycle applied in order.
- Flow control: partner InitFC and UpdateFC with scale 1, 4 or 16, limits
  for the TL clamped to 127 headers and 2,047 data credits, Flow Control
  Protocol Error, UpdateFCs required by the PCIe rules sent ahead of new TLPs
  (found from the credits of accepted TLPs), the others within 64 cycles, and
  the UpdateFC timer.
- Link control: DL_Inactive, DL_Feature, DL_Init (FC_INIT1, FC_INIT2) and
  DL_Active, the feature exchange with a partner that takes part or not,
  InitFC repetition, link down in mid-traffic, the configuration handshake,
  error event pulses and status.

The ports and their rules are specified in `doc/dll_interface.rst`, the
units in `doc/dll_architecture.rst`, and the Murphi models of the Ack/Nak
protocol and of the replay pipeline in `doc/dll_protocol_models.rst`.

## Building and testing

The test command, run by CI, is

```
make ci
```

which runs, one after another, `make lint` (Verilator `-Wall` and slang on
both blocks and their macro builds), `make elab` (both tops read by synthesis
with no latch, loop, undriven or multiply driven net), `make formal` (the
SymbiYosys proofs of `doc/formal.rst`), `make mutants` (the two mutant tables
of `doc/mutants.rst`) and `make test` (every unit and top-level test of both
blocks in the simulator, each from a random initial state, printing each
measured figure), and beside them `make coverage` (line, branch and
cover-point coverage of Huntite-TL under Verilator, `doc/coverage.rst`). It
prints the time of each. Tests listed in `dv/known_failures.txt` or
`dv/dll/known_failures.txt` still run and are reported, and do not fail the
run. `make ci CI_COVERAGE=0` leaves coverage out.

Further targets, outside CI:

| Target | What it runs |
| --- | --- |
| `make test-dll` | The data link layer's tests alone |
| `make regress` | 100 seeds of the random churn test (`REGRESS_SEEDS`, `JOBS`), or of the test named by `REGRESS_TEST`, such as the long completion log mix `log_random_mix_long` |
| `make regress-tx` | Long variants of the transmit stress tests (`dv/regress/tx_long.txt`) |
| `make model` | The Murphi protocol models of both blocks (`doc/protocol_models.rst`, `doc/dll_protocol_models.rst`); `make model-variants` runs the data link layer models' planted faults |
| `make synth` | Synthesis and timing of both tops at the slow corner, Huntite-TL then Huntite-DLL |
| `make synth-tl`, `make synth-dll` | The same for one block |
| `make pnr` | Layout of every unit of both blocks under the OpenROAD flow scripts, with equivalence checks (`doc/implementation.rst`); `make pnr-unit PNR_UNIT=<unit>` lays out one |
| `make gatesim` | Gate-level tests on the synthesized Huntite-TL netlist |
| `make rtl-equiv` | Equivalence of a reworked module with the netlist of its earlier version |
| `make vectors` | Regenerates the cocotbext-pcie header vectors |

The data link layer's longer seed list `dv/dll/tests_long.txt` runs with
`dv/run_tests.sh` as the other lists do. Its CRC vectors in
`dv/tests/cases/` are written by `dv/dll/crc/gen_crc_vectors.py` from an
independent CRC-32, and its LCRC tables by `rtl/dll/gen/lcrc_tables.py`.

Both blocks are past 40,000 cells (`hnt_top` about 490,000, `hnt_dll_top`
about 173,000), so each is laid out unit by unit. `make synth` synthesizes
and times each top whole, and `make pnr` lays out every unit of both blocks
as a top of its own, with its own ports: the eight units of Huntite-TL and
the nine unit instances of Huntite-DLL, the receive-side LCRC through the
wrapper `syn/layout/hnt_dll_lcrc_rx.sv` with that instance's parameters.
Every unit is laid out from one flow configuration, `syn/layout/config.mk`,
and one constraint file, `syn/hnt_top.sdc`, which `make synth` also reads.
The tools behind each step and their versions are listed in
`tools/README.rst`.

## Measured results

### Huntite-TL

Figures from the simulator (`make test`, in the CI run at `b61ce9a`) unless
stated. Huntite-TL's RTL is the same at `b178fe8`, where synthesis and the
gate-level tests were run, and at `2c0372b`, where every unit of both blocks
was laid out. No layout was run again after `2c0372b`, because the later
commits change nothing that the layout reads (report readers, the format of
some synthesis reports, model and test scripts, documents). The requirement
is in the third column.

| Result | Measured | Target | Make target (test) |
| --- | --- | --- | --- |
| Transmit payload, 4 KB writes at MPS 256 from every start byte 0 to 63 | 51.0 bytes/cycle | at least 40 | `make test` (`tx_throughput`) |
| Receive payload, 64-byte completions of aligned reads, two starts per beat, in order | 42.7 bytes/cycle | at least 40 | `make test` (`rx_throughput`) |
| Receive payload, same, random tag order | 44.8 bytes/cycle | at least 40 | `make test` (`rx_throughput`) |
| Completion log alone, 4 KB reads completed in any order | 40.0 bytes/cycle | at least 40 | `make test` (`tag_cpl_throughput_any_order`), listed as a known issue |
| Short TLPs per transmit beat, queued reads and 1-DW completions released together | 1.39 per beat | none given (two starts per beat) | `make test` (`ab4_two_starts`) |
| BAR read latency, last receive beat to first completion beat, less the target's own latency | 9 cycles | at most 10 | `make test` (`bar_latency`) |
| Worst configuration acknowledge under full traffic | 97 cycles | at most 512 | `make test` (`tx_reconfig_under_load`; `reconfig_latency` 72) |
| Bus Master Enable clear while the data of an aborted 64 KB write is discarded | 8 cycles | at most 512 | `make test` (`rw2_bme_clear_discard`) |
| Random churn regression (configuration changes, FLR, link down, replay waits, nullified TLPs, late credits) | 100 seeds, 100 passed, at `1f5e746` | every seed passes | `make regress` |
| Mutants | 31 rows (30 drawn, and m36, which brings back the fault of m25): 26 killed, 4 proved equivalent (m05, m17, m31, m33), 1 survivor waived (m36), at `1cee295` | every row killed or proved equivalent, at most two waived | `make mutants` (`doc/mutants.rst`) |
| Line and branch coverage of the RTL | 99.5 % of lines (3,462 of 3,481), 96.8 % of branches (1,454 of 1,502), all 26 cover points hit, from the 195 tests that passed under Verilator | 90 % | `make coverage` |
| Formal proofs | every task passes; the append writer, the class arbiter's contract and its progress bound (a candidate class is chosen within 2,913 cycles with enable high for P and Cpl, 22,881 for NP and Msg) and the tag table proved by induction, the arbiter's order and credit proofs bounded at 9 steps with posted TLPs only and at 8 steps with every class, resets and credit updates, the request unit's at 17 | no failure | `make formal` (`doc/formal.rst`) |
| Synthesis at 425 MHz, ASAP7 slow corner, worst setup slack | +561.6 ps, no failing endpoint, built for speed; period estimated after buffering and sizing 1,375.6 ps; at `b178fe8` | no negative slack | `make synth` |
| Synthesis size | 489,663 cells, 103,762.8 um2, 50 macros, at `b178fe8` | none | `make synth` |
| Reset checks of `hnt_top` on the synthesized netlist | `rst_n` reaches only the two flops of the reset synchronizer; recovery +2,077.9 ps and removal +234.7 ps at the top's own flops, at `b178fe8` | only the synchronizer, no negative slack | `make synth` |
| Layout of each unit at both corners | plain `make pnr` over all 17 units of both blocks at `2c0372b` (3,344 s, one unit at a time): every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, recovery and removal timed at every reset pin in use, both equivalence checks passing in every unit; the tightest are `hnt_tag_cpl` (WC setup +54.4 ps, BC hold +9.8 ps) and `hnt_rx_fc` (BC hold +6.2 ps) | no DRC, no negative slack | `make pnr` (`doc/implementation.rst`) |
| Gate-level tests on the synthesized netlist | on the netlist of `make synth` at `b178fe8`: reset from X, `dma_read_loop`, `dma_write`, `bar_rw` and `gate_random_short_s11` (40 random steps) pass; `gate_random_mixed_s11` passes in 4,827 s when given more than its one-hour time-out, at `1f5e746` (known issue) | pass | `make gatesim` (with a `GATE_TESTS` list that leaves out `gate_random_mixed_s11`; that test alone with `GATE_TIMEOUT=12600`) |
| Murphi tag protocol, check pipeline, log line and log bank models | 290,048, 23,122, 286,528 and 5,699,920 states, no error | no error | `make model` |

### Huntite-DLL

Figures from the simulator (`make test`, test names in `dv/dll/tests.txt`
and `dv/dll/tests_extra.txt`, in the CI run at `b61ce9a`) unless stated. The
counting of each figure is stated in `doc/dll_interface.rst`.

| Result | Measured | Target | Make target (test) |
| --- | --- | --- | --- |
| Transmit payload, 4 KB writes at MPS 256, two from each start byte 0 to 63, PHY ready high, Acks 300 cycles after each TLP | 44.3 bytes/cycle over the run (lowest over one start byte's two writes 37.1, for information) | at least 40 | `make test` (`dll_fig_tx_4k`) |
| Transmit payload, 16-byte writes, same conditions | 14.3 bytes/cycle (the replay buffer holds 256 such TLPs) | none given, reported | `make test` (`dll_fig_tx_16b`) |
| Receive payload, back-to-back 64-byte completions at two starts per beat, to the TL, no loss | 42.7 bytes/cycle | at least 40 | `make test` (`dll_fig_rx_64b`) |
| First replayed lane after the Nak, after a packet in progress | 9 cycles | at most 16 | `make test` (`dll_fig_replay_start`) |
| PHY end beat to TL end beat | 6 cycles | at most 8 | `make test` (`dll_fig_rx_latency`) |
| Nak on the PHY port after the bad TLP's end | 8 cycles | at most 16 | `make test` (`dll_fig_nak_latency`) |
| Required UpdateFC after its acknowledge | 1 cycle | at most 8 (the specification's bound) | `make test` (`dll_dl5_update_required`) |
| Replay buffer when new TLPs stall, 4 KB writes at MPS 256 | 56 TLPs, 504 lanes | 56 TLPs (the specification's coverage) | `make test` (`dll_replay_full`) |
| Mutants | 30 rows: 29 killed, 1 proved equivalent (d12), no survivor, at `1cee295` | every row killed or proved equivalent, at most two waived | `make mutants` (`doc/mutants.rst`) |
| Formal proofs | the eight Ack and Nak slots of a cycle equal a slot-by-slot reference, proved by induction at full size; the framer's sequence numbers proved by induction; the framer's lanes (no beat or lane lost, taken twice or reordered, one data bit tracked) bounded at 14 steps with one-lane TLPs, and with free TLP lengths and the ring room check at 10 steps | no failure | `make formal` (`doc/formal.rst`) |
| Synthesis at 425 MHz, ASAP7 slow corner, worst setup slack | +805.5 ps, no failing endpoint, built for speed; period estimated after buffering and sizing 990.1 ps; 172,844 cells, 31,009.0 um2, 2 macros, at `b178fe8` | no negative slack | `make synth` (`make synth-dll`) |
| Reset checks of `hnt_dll_top` on the synthesized netlist | `rst_n` reaches only the two flops of the reset synchronizer; no flop outside the units and the synchronizer, at `b178fe8` | only the synchronizer, no negative slack | `make synth` |
| Layout of each unit at both corners | in the same `make pnr` call at `2c0372b`, all nine units: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, recovery and removal timed at every reset pin in use, both equivalence checks passing in every unit; the tightest are `hnt_dll_replay` (WC setup +139.3 ps, BC hold +14.4 ps) and `hnt_dll_lcrc` (BC hold +22.7 ps) | no DRC, no negative slack | `make pnr` (`doc/implementation.rst`) |
| Murphi Ack/Nak message model | 1,192,128 states, no error, no deadlock | no error | `make model` |
| Murphi replay pipeline model | 118,897 states, no error, no deadlock | no error | `make model` |

### Both blocks

| Result | Measured | Target | Make target |
| --- | --- | --- | --- |
| Whole suite | 352 passed (196 of Huntite-TL, 156 of Huntite-DLL), 0 failed, no listed known failure failed, in the CI run at `b61ce9a` | every test passes | `make test` |
| CI on a clean clone with an empty HOME | passed in 1,616 s at `b61ce9a` on an 8-core machine: lint 31 s, elab 4 s, formal 641 s, mutants 763 s (every row of both tables) and test 177 s one after another, and coverage (1,186 s) beside them | about 30 minutes | `.ci/run` |

## Known issues

Each line gives the issue and its reason. Tests named here that fail stay in
the suite and are listed in `dv/known_failures.txt` (`dv/dll/known_failures.txt`
lists none at present).

### Huntite-TL

- No top is laid out whole, so the reset tree from the synchronizer to the
  units is timed only on the synthesized netlist buffered without
  placement, at the slow corner, and paths between units only by
  `make synth`, before layout. The units are laid out from a balanced
  synthesis of their own, while `make synth` builds each top for speed, so
  no layout is of the netlist that `make synth` times.
- The report readers of `make synth` and `make pnr` do not check port by
  port that every port has a minimum and a maximum delay (the constraint
  file sets them for all ports at once), cannot tell a reset report with
  every pin written as tied off from a top with no flip-flop of its own,
  check only the first path of the synthesis path report and the router's
  log only up to the end of detailed routing, and do not list flip-flops
  whose data input `rst_n` reaches (`doc/implementation.rst`, What was not
  run).
- The completion log alone reaches 40.0 bytes per cycle for 4 KB reads
  completed in any order (`tag_cpl_throughput_any_order`), with a few tenths
  either way seen as the stimulus timing shifts, against at least 40. The
  test passes in the CI run at `b61ce9a` (under Verilator it failed there
  and was left out of coverage) and stays listed. Finished reads held behind the
  last one to complete drain after it, one beat a cycle. At the top level
  the receive target is met in order and in random tag order.
- Completions take one more cycle through the completion check since its
  ports gained registers, which lowered the random tag order receive figure
  from 45.2 to 44.8 bytes per cycle. The check raises no error event while a
  function reset is asserted, so a poisoned or mismatched completion judged
  in those cycles (its tag is being retired) is dropped without an event.
- The gate-level random test (`gate_random_mixed_s11`) takes longer than
  the hour that `make gatesim` gives each test, so it fails there at its
  time-out. Given 12,600 s (`GATE_TIMEOUT=12600`) on the netlist of
  `b178fe8`, it passed in 4,827 s with the cycle count and checked
  transactions of `random_mixed_s11` in `make test`. Its short variant
  `gate_random_short_s11` passes within the hour.
- The arbiter's split into `hnt_tx_arb_out` and `hnt_tx_arb_drain` was not
  proved equivalent to the arbiter before it: equivalence checking gave no
  answer within 1,800 s, nor did the open tools. It rests on the unit and
  top-level tests, the mutants and the proofs.
- The arbiter's order and credit proofs and the request unit's proofs are
  bounded (depths 8 and 9 for the arbiter, 17 for the request unit).
  Progress is proved for the class arbiter alone, not from a queue to the
  link. The order proof of the request unit has no function reset or
  configuration change.
- The tasks of one proof file run one after another, and the arbiter's
  cover task, the last of its file, ended 640 s after the file started,
  against its 780 s limit, in the CI run at `b61ce9a` with the other proofs
  and coverage running beside it. On a slower or busier machine it could
  reach the limit, which fails `make formal`.
- The receive buffers assert that the parser sets `store` on every posted
  TLP with data only for a TLP that starts in segment 0. Their credit
  checks cover both segments.
- The completion log's write buffer is argued to hold at most 11 of its 16
  lines, and an assertion checks that it never overflows. The Murphi model
  of the bank rule runs at three banks of two lines, and the rule's closed
  form for the three fullest banks is checked by an assertion in simulation
  rather than by the model.
- Read data has one ready for the four streams, so the application cannot
  hold one stream while reading another.
- The posted queue reads one beat per cycle, so two short posted TLPs pair
  only from prefetched beats.
- The message unit relies on the Msg queue keeping its ready high while a
  taken message waits for its release. An assertion checks this in
  simulation only.
- The FLR acknowledge waits until the completions of answered requests are
  queued, so completion credits withheld by the link partner can delay it
  past 512 cycles. No test measures the withheld case.
- The design is about 490,000 cells. A third of the gates are in the
  completion log's line store, which drains up to four lines a cycle.
- The credit input keeps InitFC strobes that come while the block leaves
  `rst_n` in two flops without reset. They are cleared by the edge that
  first samples `fc_link_up` low, so the design relies on `fc_link_up`
  being low, and sampled low once, before it rises. If the clock never ran
  while `rst_n` was asserted and `fc_link_up` were already high at the first
  edge, they could hand the arbiter their power-up value. Huntite-DLL needs
  clock edges to raise `fc_link_up`, so it cannot cause this.
- AtomicOps are answered with UR. The parser does not check their operand
  size or address alignment for Malformed, and whether a receiver without
  AtomicOp completer support must was not settled.
- Mutant m36 (the zero fill above the stored DWs of a transmit queue's beat,
  set to ones) survives and is waived: the fill reaches only DWs after a
  TLP's end DW, which have no meaning, so no test can fail on it. It brings
  back the fault of m25, which was waived for the same reason and left the
  table when its line changed. The proofs of m05 and m31 compare the unit's
  outputs as their consumers read them (`doc/mutants.rst`).

### Huntite-DLL

- Huntite-DLL is laid out unit by unit, and each unit's netlists are
  checked against its RTL, but no equivalence check covers the whole of
  `hnt_dll_top`, and no gate-level test runs on its netlist.
- With Acks 300 cycles after each TLP, the replay buffer (512 lanes) holds
  less than 300 cycles of 4 KB writes at the full rate, so new TLPs stall in
  bursts while it waits for Acks. The figure over the whole run meets the
  target, but the rate over one start byte's two writes falls to 37.1
  bytes per cycle, and a single 4 KB write that falls inside a stall runs
  at about 27.7.
- Mutant d05 (reset value of the flow-control unit's recorded flags) is
  killed only by a unit test that releases the unit's `rst_n` with its link
  reset low, which cannot happen inside the block, where the link reset is
  high from `rst_n` on. d14 is caught by an assertion inside the replay unit
  rather than at a port. The proof of d12 closed in 295 s in the CI run at
  `b61ce9a`, but on a fault that is not equivalent it took 1,714 s with two
  solver jobs, so a change that broke that row could end at the 1,800 s
  proof limit as a proof error rather than as a survivor (the run fails
  either way).
- The replay unit departs from the modelled pipeline in five points, among
  them that it reads lanes in ring order rather than record by record, and
  that a restart takes effect once the TLP open on the port has been sent
  rather than read (`doc/dll_architecture.rst`, Relation to the pipeline
  model). The pipeline model was not changed to match them. They rest on the
  unit and top-level tests.
- A `replay_limit` shorter than a replay of a full buffer (about 256 cycles)
  lets REPLAY_TIMER expire again during every replay. The specification
  asks for at least 64.
- A TLP takes its replay buffer lanes from the Length of its header, so a
  TL that frames a TLP longer than its header says can still overrun the
  buffer. The interface specification requires the TL to frame TLPs as
  their headers give.
- Huntite-DLL gates several outputs, `fc_link_up` among them, with its raw
  `rst_n`, so they fall asynchronously to `clk` when its reset is asserted.
  A transaction layer that samples them may see one cycle of a changing
  input then.
- The 2,048-TLP window cannot be reached, because every TLP takes at least
  one of the replay buffer's 512 lanes. The rule is kept and no test covers
  it (`dll_window_2048` checks the buffer limit instead).
- The Murphi message model sends TLPs one way only, and does not separate
  the duplicate boundary at exactly half the sequence space (the directed
  test `dll_c1_dup_under_nak_scheduled` sends the oldest of 2,048
  unacknowledged TLPs again). The pipeline
  model cuts TLPs to 1 or 6 lanes and leaves out DLLPs in the output beat.
- The framer's lane proof is bounded at 14 steps with one-lane TLPs and at
  10 steps with free TLP lengths, and the rest of the replay unit and the
  other units have no proof. In the CI run at `b61ce9a` the 14-step task
  ended 524 s and the cover task, the last of the file, 629 s after the
  file started, against the 780 s limit, so the same risk applies as to
  the arbiter's cover task.
- The Murphi replay pipeline model was not run again after the replay
  buffer came to count each TLP's own lanes, and it does not model that
  count.
- The testbench allows error events of faults injected in the last 10
  cycles before a link down to be missing, checks `fc_limit` against a range
  (a TLP taken from the TL but not yet framed may be counted or not), and
  does not inject link faults during the feature exchange.
- The loop test runs one DMA read and one BAR read through Huntite-TL on
  Huntite-DLL with no faults on the link.
- The type parameter `cfg_t` is assigned to `hnt_dll_cfg_t` by bit position,
  and no check at elaboration compares the two types, so a replacement with
  other fields or another order is misread without a message. The interface
  specification requires the same 69-bit layout.
- The comment on `initfc_limit` in `hnt_dll_pkg` names only the InitFC
  DLLPs, while the field also sets the repetition of the Data Link Feature
  DLLP, as the interface specification says.
- The testbench is built under Verilator, but coverage of Huntite-DLL is not
  measured.
