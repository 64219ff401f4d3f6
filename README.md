# Benitoite-IOCB

This repository holds the blocks of the host side of a trading NIC, each usable alone: the
I/O-coherent bridge `bnt_iocb`, the market-data feed handler `bnt_feed`, and the specification
of the inline pre-trade risk gate `bnt_gate`, whose RTL is not written yet. The two built blocks
share the clock, the library modules of `rtl/` (FIFO, round-robin arbiter, RAM wrappers) and
the build. The feed handler is described under [Feed handler](#feed-handler) and the risk gate
under [Risk gate](#risk-gate). Documents, layout and building cover every block, and the other
sections are the bridge's.

Benitoite-IOCB (`bnt_iocb`) is a 512-bit I/O-coherent bridge for the host side of a NIC. Two
receive pipes write over AXI4. Every write is split into 64-byte lines, and every line takes
one of 128 trackers that asks the host's coherent port for ownership as soon as the line's
address is known. Sixteen ordering chains, one token each, let a line become visible only
after every earlier line of its AXI ID, so a descriptor is never seen before its data. A
line can be written as a stash request into a chosen core's L2, cut through from the W path
when its ownership is already held. Snoops are looked up in a CAM port of their own and are
answered in a fixed three cycles. Registers are on APB.

The bridge has every feature of its specification. It was released as 1.0, and the commit log
records what has changed since. What it still misses is listed under
[Known issues](#known-issues).

```
                 +---------------------------- bnt_iocb -----------------------------+
  AXI4 AW/W/B -->| bnt_axi_in  --seg-->  bnt_trk  <--events-->  bnt_req  ------------>|--> request
  AXI4 AR/R  <-->|  split, W staging,    128 trackers           OWN, OWN_D,          |<-- response
                 |  B, R, chains         2-stage line CAM       RD_ONCE, grants <----|<-- read data
                 |      |                  |       ^                                 |
                 |      v                  v       |                                 |
                 |   bnt_buf  <------   bnt_ord  --+--> commit queue, WB/WR_STASH -->|--> write data
                 |   128 x 64 B slots   chains, tokens                               |
                 |   (9 reg-file        cut-through                                  |
                 |    macros)  <------  bnt_snp  <-- CAM snoop port <----------------|<-- snoop
                 |      ^               3-cycle answers ---------------------------->|--> snoop response
                 |      +-------------  bnt_rd   reads from the buffer or RD_ONCE    |
  APB        <-->|   bnt_csr: ID, control, 8 stash windows, counters, interrupts     |--> o_irq
                 +-------------------------------------------------------------------+
```

## Features

- AXI4 slave, 512-bit data, 64-bit address, 6-bit ID. INCR (also across 4 KiB), WRAP and
  FIXED bursts at every size and alignment. AWUSER carries stash enable, target core and
  relaxed ordering; WUSER carries poison per beat.
- Coherent host port with request, write-data, snoop, snoop-response, response and
  read-data channels, defined in [doc/interface.rst](doc/interface.rst).
- Ownership requested ahead of commit, up to 128 lines in flight, with retry after a loss
  and a starvation rule that bounds the commit time under a hammering agent. A line loses
  ownership at most twice.
- Per-ID ordering chains with relaxed lines, one commit a cycle, and cut-through: a head
  line that holds ownership commits as its W segment is written, in the cycle after its
  last beat, and its write-data message is built from that segment.
- Partial lines merged with old data from the home; poison carried per line.
- Reads served from a committed line still in the buffer, otherwise sent as RD_ONCE, held
  behind earlier writes of the same ID. A copy holds the line's buffer slot, not its
  tracker, so no write waits on R.
- APB registers with stash steering windows, 64-bit event counters and interrupts. The C
  header is [sw/bnt_iocb_regs.h](sw/bnt_iocb_regs.h).

## Feed handler

The feed handler (`bnt_feed`) takes the A and B copies of an exchange's market-data feed from
two 100GbE receive MACs, parses each frame down to its MoldUDP64 header, keeps one copy of
every message, holds packets that arrive ahead of a gap until the other line fills it, asks a
retransmission server for what both lines lost, and gives the host one in-order stream of
records per channel. A gap that cannot be filled within its time and buffer limits is reported
by a gap record, and delivery goes on. It runs on the bridge's clock and reset and shares only
the library modules with it. The block is not released: its RTL is complete, runs end to end
in the harness and takes part in every CI target, and what still stands in the way of a release
is listed under [Feed handler known issues](#feed-handler-known-issues).

```
                  +------------------------------ bnt_feed ------------------------------+
  line A -------->| bnt_feed_rx A --cells--> bnt_feed_buf <--reads-- bnt_feed_out ------->|--> records
  (no ready)      |  parse, checks,          2 banks x 2 sub-banks     header beat,       |
                  |  match, admission,       of 256 cells, links,      payload, tkeep     |
  line B -------->| bnt_feed_rx B            reader, walker                 ^             |
                  |      |  arrivals              ^ frees                   | records     |
                  |      v                        |                         |             |
                  |   bnt_feed_seq: 32 channels, one decision a cycle, hold store,       |
                  |   gap rules, skew and retransmission timers ----> bnt_feed_req ----->|--> requests
  APB        <--->|   bnt_feed_csr: settings, channel table, status, counters, interrupt |--> o_irq
                  +-----------------------------------------------------------------------+
```

### Feed handler features

- Two receive lines of 512-bit AXI4-Stream without back-pressure, at 100 Gb/s each. Ethernet II
  with at most one VLAN tag, IPv4 with options and its header checksum, UDP and MoldUDP64
  downstream packets, heartbeats and end of session. Every bad frame is dropped and counted by
  class.
- 32 channels, each matched by its multicast address and port, with a programmed or learned
  session. Retransmissions are matched by the channel's server address and port.
- Line arbitration: one decision a cycle, duplicates dropped at the header or in the
  sequencer, packets ahead of a gap held in a hold store of 128 descriptors a line, and a skew
  window for the other line.
- Gap recovery by MoldUDP64 request frames with timeout and retries, a hold limit per channel,
  and gap records for what cannot be recovered.
- A packet buffer of two 32 KiB banks in eight `fakeram7_256x256` macros, with reservations per
  sub-bank at header time.
- Records with a 64-byte header beat and the packet's message blocks, in sequence order per
  channel.
- APB registers with the channel table, 40 counters of 64 bits and an interrupt. The C header
  is [sw/bnt_feed_regs.h](sw/bnt_feed_regs.h).

### Feed handler results

The figures below were measured on the RTL in this tree. The default harness list runs shorter
versions of the target tests than the specification's 200,000 packets a line; the full runs
are `make -C dv/feed/tb full`.

| figure | required | measured | make target |
| --- | --- | --- | --- |
| line arbitration, both lines at the input contract, 1-20 messages of 20-60 bytes, 32 channels, B delayed 0 to 425 cycles, 0.1% lost per line and none on both | no drop, no gap record, every message once and in order, 200,000 packets a line | no drop, no gap record, every message once and in order, at skews of 425 and 0 cycles (399,606 and 399,600 frames) | `make -C dv/feed/tb full` (t_line_rate) |
| line arbitration, as above, 5,000 packets a line at skews of 425, 0 and 257 cycles | as above | no drop, no gap record, every message once and in order | `make test` (t_line_rate) |
| retransmission as below, 200,000 packets a line | every lost message recovered, no gap record | all 88 common losses recovered, no gap record, request 11 cycles after the arrival that made the gap definite | `make -C dv/feed/tb full` (t_retx) |
| error frames at 200,000 packets a line, 1% in each class | none forwarded, each counted once, no gap record | 6,830 and 6,732 faulty frames on A and B, each counted once in its class, none forwarded, no gap record | `make -C dv/feed/tb full` (t_errors) |
| line arbitration on one channel, both lines at the input contract, 1-20 messages of 20-60 bytes, B delayed 425 and 0 cycles, 0.1% lost per line and none on both, 200,000 packets a line | no drop, no gap record, every message once and in order | no drop, no gap record, every message once and in order (399,596 and 399,578 frames); catch-up after a loss at skew 425 from the filling copy's last beat to the last held packet's record, worst 215 and mean 204.5 cycles | `make -C dv/feed/tb full` (t_line_rate_one) |
| line arbitration on one channel as above, 20,000 packets a line | as above | as above; catch-up worst 209, mean 203.7 cycles | `make test` (t_line_rate_one) |
| bounded loss at 200,000 packets a line, silent server | every gap a gap record within the bound | worst life 3,328 cycles against a bound of 24,548 | `make -C dv/feed/tb full` (t_bounded_loss) |
| bounded loss with all 32 channels losing one packet slot on both lines together, repeated, records ready | every gap a gap record within the specification's bound | worst life 1,280 cycles against 6,312 (retransmission off), 1,506 against 22,448 (silent server), 8 against 2,208 (hold limit) | `make test` (t_bounded_loss_all) |
| frames cut inside their headers, 228 a seed among good traffic | each counted once in the class of the zero-fill rule, no effect on good traffic | 96 ERR_PROTO, 58 ERR_IPV4 and 74 ERR_LENGTH a seed, each as the reference model expects; no drop or gap among the good frames | `make test` (t_cut_headers) |
| latency of an in-order packet, block otherwise idle | header beat at most 8 cycles after the last input beat | 8 cycles worst, 7.17 mean | `make test` (t_latency) |
| retransmission, 0.05% lost on both lines and 0.1% more on one, half the input contract, server at 2,000 cycles, 24,000 packets a line | every lost message recovered, no gap record, request within 16 cycles of the gap becoming definite | all recovered, no gap record, request 11 cycles after the arrival that made the gap definite (also with a lossy server) | `make test` (t_retx) |
| bounded loss, silent server | every gap a gap record within the specification's bound | 38 gaps, worst life 3,140 cycles, within the bound | `make test` (t_bounded_loss) |
| error frames, 1% of frames in each class on both lines | none forwarded, each counted once in its class | 420 faulty frames, each counted once in its class, none forwarded | `make test` (t_errors) |
| back-pressure, records ready 50% of cycles with a long stall (t_backpressure), and two stalls of 20,000 cycles at the input contract (t_rec_stall) | no deadlock, every cell free when idle, every drop counted, no message twice | 5,949 and 8,231 frames dropped and counted, every cell and hold descriptor free at the end, records tile every channel | `make test` (t_backpressure, t_rec_stall) |
| clock, full block at the ASAP7 slow corner, before placement, reset timed with a 650 ps tree budget | 425 MHz, no negative slack | worst slack +68.2 ps, total negative slack 0, worst reset path +68.2 ps (327,237 cells, 69,305 registers, 14 macros) | `make synth-feed` |
| layout of each unit at 425 MHz, slow and fast corners | every net routed, no router violation, no negative setup or hold slack | met by all eight units laid out (see [Feed handler layout](#feed-handler-layout)) | `make pnr-feed` |
| routed netlist of each unit against its RTL | equal | proved equal, all eight units | `make pnr-feed` |
| synthesized netlist at full size | passes one top-level test, every control output known after reset from X | t_smoke passes, all six control outputs known (326,414 cells) | `make gls-feed` |
| line and branch coverage of the feed handler's RTL, after exclusions | 90% each | 100.0% of lines (343), 100.0% of branches (488); 99.7% and 99.6% before the three exclusions | `make coverage` |
| cover points of the feed handler's test plan hit | every one | 169 of 169 | `make coverage` |
| buffer pool at 32 cells: no cell handed out while held, free count and reservations exact | proved | proved by k-induction (depth 8) | `make formal` |
| sequencer at two channels: records tile each channel's sequence space | proved | no failure within 9 cycles of reset (bounded check, depth 9); not proved | `make formal` |
| sequencer: every gap ends within the specification's bound | proved | not proved; checked as SVA in unit/feed_seq_props, and by t_bounded_loss_all | `make formal`, `make test` |
| mutants, 30 one-line RTL faults of the feed handler (deliberate test bugs) | each caught or proved equivalent, at most two waived | 29 caught, 1 proved equivalent, none waived | `make mutants-ci` |
| protocol models of the channel and the sequencer pipeline | no deadlock, no ordering or hold-store violation | none found (3,646,323 states in 54 s and 1,078,613 states in 58 s) | `make model` |

The unit testbenches of the receive, buffer, sequencer, request, output and register units,
the property testbenches of the buffer pool and the sequencer, and the 55 runs of the harness
list pass in Verilator and in the second simulator. The buffer unit testbench measures the
packet reader at 0.997 to 0.998 cells per cycle with a change of the write phase at every
frame, 0.996 with a line at the input contract, and 0.980 to 0.986 while both lines write a
cell every cycle, against one cell per cycle in the architecture; the record stream needs at
most 0.58 beats per cycle.

### Feed handler layout

The feed handler's sizes are constants of its package, not parameters, so `make pnr-feed`
lays it out unit by unit at full size, from the layout configuration and constraints of the
bridge (`syn/pnr/`). `make pnr` runs `make pnr-bridge` and then `make pnr-feed`. The buffer
and the sequencer are past 40,000 cells, so they are laid out by their submodules: one bank of
the buffer with its four `fakeram7_256x256` macros, and the sequencer's hold store (three
`fakeregfile_128x64` macros), timers and decision. The register unit, at 45,475 cells, has no
parameter or submodule to cut it by and is laid out whole. The receive unit is laid out as
line A. The macros of the bank and of the hold store are placed by
`syn/pnr/bnt_feed_macros.tcl` in one row along the top of the core, with their pins on routing
tracks and clear of the power straps, as in the bridge's line buffer.

Layout of each unit at 425 MHz (2.353 ns), ASAP7 slow (WC) and fast (BC) corners, after
detailed routing and extraction, `make pnr-feed`:

| unit | cells after synthesis | cell area (um2) | utilisation | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | unrouted nets | router violations |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bnt_feed_rx | 38,898 | 6,927 | 57.9% | 391.7 | 68.2 | 677.0 | 17.5 | 0 | 0 |
| bnt_feed_req | 21,125 | 3,666 | 53.3% | 871.7 | 60.6 | 908.8 | 31.2 | 0 | 0 |
| bnt_feed_out | 13,994 | 2,787 | 59.5% | 443.6 | 68.0 | 706.5 | 20.8 | 0 | 0 |
| bnt_feed_csr | 45,475 | 7,923 | 55.5% | 378.2 | 64.0 | 1,035.4 | 25.0 | 0 | 0 |
| bnt_feed_buf_bank | 34,238 | 17,560 (11,008 of macros) | 49.4% | 183.5 | 85.2 | 575.5 | 38.6 | 0 | 0 |
| bnt_feed_seq_hold | 9,831 | 2,520 (826 of macros) | 52.1% | 531.8 | 89.9 | 1,117.8 | 24.1 | 0 | 0 |
| bnt_feed_seq_timer | 4,178 | 640 | 50.2% | 555.2 | 71.1 | 1,119.4 | 24.1 | 0 | 0 |
| bnt_feed_seq_decide | 4,293 | 650 | 60.3% | 46.7 | 0.0 | 496.8 | 0.0 | 0 | 0 |

Every figure meets its target. The routed netlist of each unit was proved equal to its RTL by
the equivalence checker in `make pnr-feed`, which took 1,488 s with 4 cores (`PNR_CORES=4`) on
a machine shared with other jobs, on the present RTL and constraints.
bnt_feed_seq_decide has no registers, so it is timed from its input ports to its output ports,
and its hold slack of 0 is that of ports wired to ports. Most of the area that bnt_feed_rx
gains over synthesis is the 6,834 hold buffers that the layout adds after the clock tree,
because every input has a minimum delay of 0 and the unit has 14,449 port bits, most of them
channel settings and channel view.

The layouts stand for the full block as follows. Laid out at full size are the receive unit
with its match across all 32 channels, the request unit, the output unit, the register unit,
a buffer bank with its macros, pools, write queues and links, and the sequencer's hold store,
timers and decision. Line B's receive unit, the second bank and the second hold store are the
same logic. Timed only by `make synth-feed` are the buffer's packet reader and skid queue, the
sequencer's own logic (channel state, event pick, bypass, output stage and queues, some 75,000
of its 102,000 cells), the top level's join of counter events, and every path between units,
which the layouts cut at the unit ports with 30% of the period as port delay on each side.

### Feed handler known issues

The list below is also in [dv/known_issues.txt](dv/known_issues.txt). Every test of the feed
handler passes, and no data corruption or hang is known. The block is not released, because
its gap bound is not proved, its sequencer's own logic is in no layout, and the bound's term
for a pending re-examination is far larger than the rest of the bound.

| entry | what is missing, and why |
| --- | --- |
| gap bound proof | `make formal` does not prove the gap bound: W is 962 cycles at two channels, and the lemmas on the timers and the event pick were not written. The bound is checked as SVA in `unit/feed_seq_props` on gaps in which records, requests and frees stayed ready, and by t_bounded_loss_all at the top level. |
| record tiling proof | The sequencer's record tiling is a bounded check of depth 9 from reset at two channels, with the configuration held constant. |
| pool frees | The buffer pool's proof assumes that every free names a held cell once; that the reader and the walker free exactly each packet's cells is checked in `unit/feed_buf_props` only. |
| re-examination term | The bound's term V for a re-examination pending when E stops reaches 1,579,008 cycles at 32 channels, because the re-examination source rotates over every pending channel and takes one list head an event. Keeping a channel until its re-examination ends, or freeing a list's stale heads in one decision, would shrink it; neither was done, and no test builds the case. |
| layout | `make pnr-feed` lays out the buffer and the sequencer by their submodules only, so the buffer's reader, the sequencer's own logic, the top level's event join and the paths between units are timed before placement only. The register unit is laid out whole at 45,475 cells. `make gls-feed` runs the synthesized netlist, not a routed one. |
| reader balance | While both lines write a cell every cycle, the buffer's packet reader reads 0.980 to 0.986 cells per cycle, because changes of the write phase pile up on one sub-bank; the architecture states one cell per cycle. |
| latency margin | The latency target is met with no margin for a one-beat frame or one whose last beat starts a cell (8 cycles). |
| mutants | No mutant row fell in the buffer's files, and none runs the feed harness. |
| counters | The 64-bit counters are never run past 2^32 events in a test. |

## Risk gate

The risk gate (`bnt_gate`) sits on the NIC's order-entry path. It checks every Enter Order
and Replace Order against per-symbol and per-session limits, forwards the orders that pass,
drops the others with a reject record, and keeps open exposure, positions and credit current
from the exchange's responses, so that no order can take a symbol or a session past a limit
even if every open order were filled. Its specification, architecture, design review table
and protocol models are in `doc/gate/`, and the register header is
[sw/bnt_gate_regs.h](sw/bnt_gate_regs.h), compiled by `make test`. The RTL and the harness are
not written yet; the two protocol models pass `make model`:

| figure | required | measured | make target |
| --- | --- | --- | --- |
| order lifecycle model: one session, one symbol, three UserRefNums, quantities 0-3 | no exposure below what the exchange could fill, no room below zero, every reservation released, no unexpected message, no deadlock | none found (2,572,073 states in 15 s) | `make model` |
| event pipeline model: two symbols, four slots, seven meeting cases at every spacing | entry and symbol state at the decision equal the tables, replays exact, decisions in pick order, every run ends | none found (80,198 states in 2 s), after the replay fix that the model showed was needed | `make model` |

## Documents

| document | contents |
| --- | --- |
| [doc/interface.rst](doc/interface.rst) | ports, host-port protocol, ordering, registers, errors, performance |
| [doc/architecture.rst](doc/architecture.rst) | units, the signals between them, pipelines, slot pool, buffer ports |
| [doc/models.rst](doc/models.rst) | the two protocol models and what they check |
| [doc/verification.rst](doc/verification.rst) | test plan: checks, tests and cover points for each rule |
| [doc/design_review.rst](doc/design_review.rst) | faults found in the plan, their fixes and covering tests |
| [formal/README.rst](formal/README.rst) | the properties proved on bnt_ord and bnt_snp, and their assumptions |
| [doc/feed/interface.rst](doc/feed/interface.rst) | the feed handler's ports, frames, records, sequencing, errors, reset and registers |
| [doc/feed/architecture.rst](doc/feed/architecture.rst) | the feed handler's units, the signals between them, buffer, sequencer and hold store |
| [doc/feed/models.rst](doc/feed/models.rst) | the feed handler's two protocol models and what they check |
| [doc/feed/design_review.rst](doc/feed/design_review.rst) | faults found in the feed handler's plan and its later changes, their fixes and covering tests |
| [doc/feed/verification.rst](doc/feed/verification.rst) | the feed handler's test plan: checks, tests and cover points for each rule |
| [doc/gate/interface.rst](doc/gate/interface.rst) | the risk gate's ports, messages, checks, exposure accounting, meeting table, registers, errors, reset and targets |
| [doc/gate/architecture.rst](doc/gate/architecture.rst) | the risk gate's units, merge, pipeline, forwarding, speculation and replay, tables and budgets |
| [doc/gate/design_review.rst](doc/gate/design_review.rst) | faults found in the risk gate's plan and specification, their fixes and the tests that will cover them |
| [doc/gate/models.rst](doc/gate/models.rst) | the risk gate's two protocol models and what they check and leave out |
| [tools/README.rst](tools/README.rst) | the tool flow: which tool runs each step, and versions |

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | SystemVerilog of the bridge and the library modules, `bnt_iocb.f` (design) and `bnt_iocb_sim.f` (adds the register-file macro model); macro models in `rtl/sim/` |
| `rtl/feed/` | the feed handler, `bnt_feed.f` (design) and `bnt_feed_sim.f` (adds the macro models) |
| `dv/unit/` | unit testbenches of the splitter, tracker table, ordering and snoop units, and of the feed handler's receive, buffer, sequencer, request, output and register units (`feed_*`) |
| `dv/feed/tb/`, `dv/feed/refmodel/` | the feed handler's C++ harness, and its frame library and reference model |
| `dv/tb/`, `dv/refmodel/` | top-level C++ harness and the transaction-level reference model |
| `dv/cover/` | cover points bound into the design for `make coverage` |
| `dv/model/` | rumur models of the host-port protocol, the tracker pipeline, the feed channel protocol, the sequencer pipeline, and the risk gate's order lifecycle and event pipeline |
| `dv/mutants/` | the mutant table (deliberate test bugs) and its scripts |
| `dv/tests/cases/` | directed cases written by the project |
| `formal/` | SymbiYosys proofs of the ordering and snoop units, and of the feed handler's buffer pool and sequencer |
| `syn/` | timing constraints, and the layout configuration and report script (`syn/pnr/`) |
| `tools/` | make include and scripts of the in-house tool flow |

## Building and testing

`.ci/run` installs what it needs and runs `make lint`, `make test`, `make elab`,
`make mutants-ci`, `make coverage` and `make formal`, each over both built blocks. The test
command is:

```
make test
```

It runs the unit testbenches of both blocks (three seeds each), both reference models'
self-tests, a compile of both register headers, both top-level harness lists
(`dv/tb/tests.list`, results `tb/...`, and `dv/feed/tb/tests.list`, results `feed/...`) and
the bridge's tests that do not depend on its size in a build at NTRK=16 and NCHAIN=4
(`dv/tb/tests_small.list`, results `tb_small/...`), and closes with `N passed, M failed`. The unit testbenches, among them `ord_props`, `snp_props`,
`feed_buf_props` and `feed_seq_props` with the simulation assertions of the formal property
modules, and the whole harness list run in
Verilator and again in the second simulator, whose results end in `@sim2` (as in
`unit/ord/seed1@sim2`). `make test-sim` runs the second simulator's part alone. Lint and
coverage use Verilator alone. Tests listed in [dv/known_issues.txt](dv/known_issues.txt) still
run and are reported, but do not fail the target. `make lint`, `make elab`, `make coverage`,
`make formal` and `make mutants-ci` take both blocks. `.ci/run` took 33.4 minutes of wall time
on an 8-core machine, from a fresh clone with an empty HOME (21.7 minutes in an earlier run of
the same tests on the same kind of machine). `make test` gave 422 passed and 0 failed, and the
60 mutant rows took 10.5 minutes. Held to 2 of the 8 cores with `taskset`, the same run took
116.5 minutes, of which the mutant rows took 36.9; the job counts there still followed the 8
cores that the machine reports. It has not been timed on a 2-core machine.

Other targets: `make synth` and `make synth-feed` (full-size synthesis and timing of each
block), `make -C dv/feed/tb full` (the feed handler's 200,000-packet runs), `make pnr` (layout
of each unit of both blocks, `make pnr-bridge` and `make pnr-feed`), `make model` (protocol
models), `make -C dv/tb full` (requirement-size runs) and `make -C dv/tb sweep` (line rate
against home latency), all outside CI. `make gls`, also outside CI, runs `make gls-bridge` and
`make gls-feed`. `make gls-feed` synthesizes the feed handler at full size, runs its harness's
t_smoke on the netlist and checks that every valid, o_irq and APB output is known after reset
from unknown values (30 minutes on a machine shared with other jobs). `make gls-bridge` synthesizes the bridge at 16 trackers and 4
chains with the full buffer, runs
t_smoke on the netlist and checks in the simulator that every valid and ready,
`o_hp_active`, `o_irq`, `o_pready` and `o_pslverr` is known in each cycle after reset from
unknown values (both pass on the present RTL, 8.3 minutes on a machine shared with other jobs).

`make coverage` rebuilds the unit testbenches and the harness under `build/coverage/` with
Verilator's line coverage, which also counts both arms of every `if` and conditional operator
as branches, runs the same seeds and list as `make test`, and prints the line and branch
figures of each RTL file. A point counts as covered when any instance in any run reached it.
The harness build also binds the cover points of `dv/cover/` into the design, and the hit
count of each is printed. The target fails below 90% of the RTL's lines or branches after
exclusions and on a cover point never hit. The test plan, with each rule of the interface
mapped to its tests and cover points, is [doc/verification.rst](doc/verification.rst).
Exclusions and their reasons are in [dv/coverage_exclusions.txt](dv/coverage_exclusions.txt).

`make coverage` then does the same for the feed handler under `build/coverage/feed/`, from its
unit testbenches (`feed_*`) and the whole of `dv/feed/tb/tests.list`, against
`rtl/feed/bnt_feed.f`, with the cover points of `dv/cover/bnt_feed_cov.sv`, and fails on either
block's shortfall. The feed handler's test plan is
[doc/feed/verification.rst](doc/feed/verification.rst).

`make mutants-ci` applies every row of the mutant table ([dv/mutants/](dv/mutants/README.rst))
to a copy of the RTL and runs the tests that must catch it, half of `nproc` rows at once. The
table holds the bridge's 30 rows and the feed handler's 30 (ids 37 to 66). The harness rows
share one build of the harness and recompile only the model files that their fault changes.
In the release's CI run on 8 cores, the bridge's 30 rows took 3.3 minutes; the feed handler's
30 rows, all run against its unit testbenches, took 13.1 minutes alone with `NPROC=2`.

## Measured results

| figure | required | measured | make target |
| --- | --- | --- | --- |
| line rate, 100,000 aligned 4-16 line bursts, 16 IDs, 80-cycle home, no snoops | >= 0.93 lines/cycle | 0.999 | `make -C dv/tb full` (t_line_rate) |
| line rate, as above with 5% of lines snooped | >= 0.80 lines/cycle | 0.937 | `make -C dv/tb full` (t_line_rate_snoop) |
| line rate, 100,000 lines of unaligned 1-16 line packets with partial first and last lines, each followed by a 16-byte descriptor line, 16 IDs, 80-cycle home | none | 0.744 | `make -C dv/tb full` (t_line_rate_partial) |
| partial lines, 3,000 one-line writes at offset 32 (6,000 partial lines), 80-cycle home | >= 0.45 lines/cycle, 90% of the buffer write port's bound for merged lines (design review DR11) | 0.496 on seeds 1, 2 and 3 | `make test` (t_dr11) |
| snoop answer, request channel held off 1,000 cycles | miss <= 3, hit <= 5 cycles | 3 worst for MISS and INV; every answer of every test is checked against 3 and 5 | `make test` (t_snoop_wait, t_dr8) |
| stash request after a line's last W beat, whenever the interface's port conditions hold | <= 4 cycles | within 4 for every line that met them (all 24 whole lines of t_stash_cut); 2 cycles in each of the 98 of 119 rounds that met them behind 25 paced partial segments with read data around the last beat, and in each of the 20 of 26 rounds behind a segment held by read data | `make test` (t_stash_cut, t_dr10, t_repair_cut_paced, t_repair_cut_blocked) |
| commit time under a hammering agent, L = 80 | specification's bound, 876 + 65 cycles | 301 cycles worst (263 with lines written on two IDs) | `make test` (t_corner_starve_full, t_snoop_wait, t_release_hammer_shared) |
| descriptor order, 16 streams, 4 agents, 5% snooped, resets | zero violations | zero | `make test`, `make -C dv/tb full` (t_desc_order) |
| ordering, single commit, snoop rules and answer timing of bnt_ord and bnt_snp at 4 trackers and 2 chains | proved | proved by k-induction (depth 8) | `make formal` |
| line and branch coverage of the RTL, after exclusions | 90% each | 100.0% of lines (376), 99.2% of branches (587 of 592) | `make coverage` |
| cover points of the test plan hit | every one | 289 of 289 | `make coverage` |
| mutants, 30 one-line RTL faults (deliberate test bugs) | each caught or proved equivalent, at most two waived | 30 caught, none waived | `make mutants-ci` |
| protocol models of the host-port messages and the tracker pipeline | no deadlock, no ownership, data or ordering violation | none found in any model | `make model` |
| setup slack of the full design at 425 MHz, slow corner, before placement, reset timed with a 650 ps tree budget | >= 0 ps | +115 ps, total negative slack 0; reset paths +115 ps | `make synth` |
| layout of each unit at 425 MHz, slow and fast corners | every net routed, no router violation, no negative setup or hold slack | met by all eight units | `make pnr-bridge` |
| routed netlist of each unit against its RTL | equal | proved equal, all eight units | `make pnr-bridge` |
| synthesized netlist at 16 trackers and 4 chains | passes one top-level test, every control output known after reset from X | t_smoke passes, all 15 control outputs known (100,911 cells) | `make gls-bridge` |

Line rate against home latency, 20,000 lines of aligned bursts on 16 IDs, no snoops
(`make -C dv/tb sweep`):

| home latency L (cycles) | 20 | 40 | 80 | 120 | 160 |
| --- | --- | --- | --- | --- | --- |
| lines per cycle | 0.998 | 0.997 | 0.995 | 0.935 | 0.723 |

Synthesis of the full design at 425 MHz (2.353 ns), ASAP7 slow corner (SS, RVT cells; the
register-file macro has one Liberty file, which stands in for the slow corner), before
placement, `make synth`:

| figure | value |
| --- | --- |
| cells | 249,620, of them 40,971 registers and 9 fakeregfile_128x64 macros |
| area, macros included | 35,746 um2 |
| worst setup slack | +115 ps (target 0, met) |
| total negative slack | 0 |
| worst slack of a path from i_rst_n | +115 ps, to o_wready, o_bvalid and o_rvalid |
| estimate after layout (wires, clock tree, port buffers) | clock met with 266 ps to spare |

| unit | registers | worst slack (ps) | worst path |
| --- | --- | --- | --- |
| bnt_ord | 6,219 | 170 | i_rst_n to a chain's next-head register |
| bnt_csr | 1,868 | 258 | i_paddr to the counter hold register |
| bnt_axi_in | 9,439 | 314 | i_rst_n to the W segment queue's count |
| bnt_req | 1,254 | 327 | i_rst_n to the request arbiter's mask |
| bnt_buf | 1,154 | 339 | i_rst_n to the free vector |
| bnt_trk | 15,857 | 446 | i_rst_n to a tracker's state |
| bnt_rd | 3,026 | 490 | bnt_ord's chain state to a read's state |
| bnt_snp | 2,154 | 697 | i_rst_n to the snoop queue's read pointer |
| (inputs, outputs) | | 115 | i_rst_n to o_wready, o_bvalid and o_rvalid |

The unit rows count registers, because the netlist is flat after synthesis and only registers
keep the name of their unit. The reset is timed like any input, with its net ideal before
placement and a maximum input delay of 1,356 ps, the 706 ps of every port and 650 ps for the
buffer tree that layout builds to the registers of the block. That budget is scaled from the
layout of bnt_trk at NTRK=16 (`make pnr-bridge`), whose last reset reader was 331 ps after the
port, with the two more levels of buffers that 69,305 registers need and a quarter more for
wires. Most of the worst paths now start at the reset, and `make synth` fails when no path
from it is timed or its slack is negative. Synthesis builds for its own estimate of the layout
and trades any time it has to spare there for area, so the slack timed before placement moves
by hundreds of picoseconds between edits of unrelated logic. The runs of the release gave,
oldest first, -132, -2, -12, -290, -104, -33, -89 and -245 ps, and the run with the starved
commit registered at the grant gave +220 ps with the reset untimed. The last run before the W
path's rule for last beats gave +133 ps. The run in the tables is
the only one of the present RTL, with the synthesis script keeping 15% of the period free
(tools/README.rst).

Placement and routing (`make pnr`) run one unit at a time, because a design past 40,000 cells
is laid out at a reduced size or unit by unit, and the top level stays far past that at
reduced sizes: 100,911 cells at NTRK=16 and NCHAIN=4 (`make gls-bridge`), since most of its logic
does not grow with the number of trackers. Each of the eight units is laid out
alone at NTRK=16 and NCHAIN=4, where the largest, bnt_axi_in, has 34,162 cells. The line
buffer keeps its 128 slots and nine macros at that size, because its slot count does not
follow NTRK. Every unit's logic is in one layout. Only the top level's own logic (the
o_hp_active register and the gates that join event signals) is in none.

The layouts stand for the full design as follows. The paths that do not depend on NTRK are
laid out at full size: the 512-bit data paths (W staging, the commit queue and its merge, read return),
the buffer macros and their ports, the AXI splitters and the 64-entry burst table, the snoop
answer path and the APB registers. The selections across trackers have 16 inputs in place
of 128, three levels of logic fewer: the line CAM and release pick of bnt_trk, the chain
heads and relaxed pick of bnt_ord, the request pick of bnt_req and the tracker lookups of bnt_rd and bnt_snp. These paths have more slack after layout than they
would at full size, and at full size they are timed only by `make synth`. Paths between
units are cut at the unit ports, where each side takes 30% of the period as port delay, and
are timed as a whole only by `make synth`.

The layout constraints (`syn/pnr/bnt_iocb_pnr.sdc`) have the clock and port delays of
`make synth`, and time the reset as well, because the layout buffers its net. Every port has
a maximum delay of 30% of the period and a minimum delay of 0. Against a propagated clock,
that minimum makes hold repair pad each input path by the clock tree's latency. These hold
buffers and a buffer on every port are most of the area that the units with many ports gain
over synthesis (bnt_req, 474 um2 after synthesis). The nine macros of bnt_buf are placed by
`syn/pnr/bnt_buf_macros.tcl` in two rows, with their pins on routing tracks and clear of the
power straps, because the flow's macro placer left router violations at their pins.

Layout of each unit at 425 MHz (2.353 ns), ASAP7 slow (WC) and fast (BC) corners, after
detailed routing and extraction, `make pnr`:

| unit | cells after synthesis | cell area (um2) | utilisation | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | unrouted nets | router violations |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bnt_axi_in | 34,162 | 6,046 | 59.4% | 330.4 | 70.0 | 647.8 | 27.0 | 0 | 0 |
| bnt_trk | 9,678 | 1,651 | 56.4% | 780.9 | 69.1 | 862.2 | 24.4 | 0 | 0 |
| bnt_req | 3,517 | 916 | 87.0% | 249.7 | 0.0 | 616.8 | 0.0 | 0 | 0 |
| bnt_ord | 16,363 | 3,661 | 71.2% | 219.9 | 70.5 | 584.6 | 15.8 | 0 | 0 |
| bnt_snp | 7,855 | 1,539 | 61.3% | 472.3 | 0.0 | 716.9 | 0.0 | 0 | 0 |
| bnt_buf | 8,838 | 4,787 (2,528 of macros) | 60.1% | 464.5 | 89.8 | 743.4 | 22.0 | 0 | 0 |
| bnt_rd | 11,783 | 2,252 | 59.6% | 328.1 | 62.6 | 647.6 | 16.0 | 0 | 0 |
| bnt_csr | 7,975 | 1,265 | 52.3% | 832.4 | 84.1 | 1,266.3 | 24.3 | 0 | 0 |

Every figure meets its target (no negative slack, no unrouted net, no router violation). The
hold slack of 0 in bnt_req and bnt_snp is that of ports wired straight to ports
(i_oslot_idx to o_issue_old_slot, i_hp_snp_addr to o_scam_laddr), where both minimum delays
are 0. Utilisation is the cell area over the core area, fill excluded. The routed netlist
of each unit was proved equal to its RTL at the size laid out by the equivalence checker. The
bnt_axi_in row is from `make pnr-bridge PNR_UNITS=bnt_axi_in PNR_CORES=3` on the present RTL
(117 s). The other seven rows are from one run of `make pnr-bridge PNR_CORES=4` on the same RTL
of their units and the present constraints (798 s, on a machine shared with other jobs).

## Known issues

Release 1.0 has every feature of the specification, and no data corruption or hang is known.
The list below is kept, a line and a reason each, in
[dv/known_issues.txt](dv/known_issues.txt), which `make test` reads. Every entry is a missed
target or a limit of the checks, not a failing test.

| entry | what is missed, and why |
| --- | --- |
| layout scope | `make pnr` lays out each unit alone at NTRK=16 and NCHAIN=4, so paths between units, the selections across all 128 trackers and the top level's own logic are timed only by `make synth`. |
| formal scope | The proofs check the properties in `formal/` at NTRK=4 and NCHAIN=2. The RTL's own assertions run only in simulation, because the formal front end does not take them, and bnt_ord's write-data fields are not checked. |
| gate-level scope | `make gls` runs t_smoke on the synthesized netlist at NTRK=16 and NCHAIN=4, not on a routed one, and checks from unknown values only the control outputs over 200 idle cycles. |
| harness size | The harness models 128 trackers and 16 chains only. Built at NTRK=16 it fails 9 tests on figures of the full size, and only t_smoke (`make gls`) and the three third-loss tests (`make test`, group tb_small) are run there. |
| CI time | `.ci/run` must finish well inside two hours on 2 cores. Held to 2 of the 8 cores with `taskset` it took 116.5 minutes, just inside two hours and not well inside them; it has not been timed on a 2-core machine. On 8 cores it took 33.4 minutes, past the aim of half an hour. |
| reset tree | `make synth` and `make synth-feed` time every path from i_rst_n at full size against a budget of 650 ps for the reset's buffer tree, scaled from the layout of bnt_trk at NTRK=16 with a quarter added for wires, which was not measured. No layout builds the full-size tree, and `make pnr` times the reset within each unit only. |
| counters | The 64-bit event counters are never run past 2^32 events in a test. |
