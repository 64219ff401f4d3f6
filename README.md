# Benitoite-IOCB

Benitoite-IOCB (`bnt_iocb`) is a 512-bit I/O-coherent bridge for the host side of a NIC. Two
receive pipes write over AXI4. Every write is split into 64-byte lines, and every line takes
one of 128 trackers that asks the host's coherent port for ownership as soon as the line's
address is known. Sixteen ordering chains, one token each, let a line become visible only
after every earlier line of its AXI ID, so a descriptor is never seen before its data. A
line can be written as a stash request into a chosen core's L2, cut through from the W path
when its ownership is already held. Snoops are looked up in a CAM port of their own and are
answered in a fixed three cycles. Registers are on APB.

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
  and a starvation rule that bounds the commit time under a hammering agent.
- Per-ID ordering chains with relaxed lines, one commit a cycle, and cut-through stash
  requests from the W staging register.
- Partial lines merged with old data from the home; poison carried per line.
- Reads served from a committed line still in the buffer, otherwise sent as RD_ONCE, held
  behind earlier writes of the same ID.
- APB registers with stash steering windows, 64-bit event counters and interrupts. The C
  header is [sw/bnt_iocb_regs.h](sw/bnt_iocb_regs.h).

## Documents

| document | contents |
| --- | --- |
| [doc/interface.rst](doc/interface.rst) | ports, host-port protocol, ordering, registers, errors, performance |
| [doc/architecture.rst](doc/architecture.rst) | units, the signals between them, pipelines, slot pool, buffer ports |
| [doc/models.rst](doc/models.rst) | the two protocol models and what they check |
| [doc/design_review.rst](doc/design_review.rst) | faults found in the plan, their fixes and covering tests |
| [formal/README.rst](formal/README.rst) | the properties proved on bnt_ord and bnt_snp, and their assumptions |
| [tools/README.rst](tools/README.rst) | the tool flow: which tool runs each step, and versions |

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | SystemVerilog, `bnt_iocb.f` (design) and `bnt_iocb_sim.f` (adds the register-file macro model) |
| `dv/unit/` | unit testbenches of the splitter, tracker table, ordering and snoop units |
| `dv/tb/`, `dv/refmodel/` | top-level C++ harness and the transaction-level reference model |
| `dv/model/` | rumur models of the host-port protocol and the tracker pipeline |
| `dv/mutants/` | the mutant table (deliberate test bugs) and its scripts |
| `dv/tests/cases/` | directed cases written by the project |
| `formal/` | SymbiYosys proofs of the ordering and snoop units |
| `syn/` | timing constraints |
| `tools/` | make include and scripts of the in-house tool flow |

## Building and testing

`.ci/run` installs what it needs and runs `make lint`, `make test`, `make elab`,
`make mutants-ci`, `make coverage` and `make formal`. The test command is:

```
make test
```

It runs the unit testbenches (three seeds each), the reference model's self-tests, a compile
of the register header and the top-level harness list (`dv/tb/tests.list`), and closes with
`N passed, M failed`. Tests listed in [dv/known_issues.txt](dv/known_issues.txt) still run
and are reported, but do not fail the target. Other targets: `make synth` (full-size
synthesis and timing), `make model` (protocol models, outside CI), `make -C dv/tb full`
(requirement-size runs) and `make -C dv/tb sweep` (line rate against home latency).

`make coverage` rebuilds the unit testbenches and the harness under `build/coverage/` with
Verilator's line coverage, which also counts both arms of every `if` and conditional operator
as branches, runs the same seeds and list as `make test`, and prints the line and branch
figures of each RTL file. A point counts as covered when any instance in any run reached it.
Exclusions and their reasons are in [dv/coverage_exclusions.txt](dv/coverage_exclusions.txt).

`make mutants-ci` applies every row of the mutant table ([dv/mutants/](dv/mutants/README.rst))
to a copy of the RTL and runs the tests that must catch it, half of `nproc` rows at once. The
harness rows share one build of the harness and recompile only the model files that their
fault changes. On an 8-core machine shared with other builds, a run of all 30 rows took 5.0
minutes of wall time and 17 minutes of CPU time with two rows at once (`MUTANT_JOBS=2`), and
9.6 minutes pinned to two of the cores with `NPROC=2`.

## Measured results

| figure | required | measured | make target |
| --- | --- | --- | --- |
| line rate, 100,000 aligned 4-16 line bursts, 16 IDs, 80-cycle home, no snoops | >= 0.93 lines/cycle | 0.999 | `make -C dv/tb full` (t_line_rate) |
| line rate, as above with 5% of lines snooped | >= 0.80 lines/cycle | 0.941 | `make -C dv/tb full` (t_line_rate_snoop) |
| snoop answer, request channel held off 1,000 cycles | miss <= 3, hit <= 5 cycles | 3 worst for MISS and INV; every answer of every test is checked against 3 and 5 | `make test` (t_snoop_wait, t_dr8) |
| stash request after a line's last W beat | <= 4 cycles | within 4 for every cut-through line | `make test` (t_stash_cut, t_dr10) |
| commit time under a hammering agent, L = 80 | specification's bound, 849 + 33 cycles | 299 cycles worst | `make test` (t_corner_starve_full, t_snoop_wait) |
| descriptor order, 16 streams, 4 agents, 5% snooped, resets | zero violations | zero | `make test`, `make -C dv/tb full` (t_desc_order) |
| ordering, single commit, snoop rules and answer timing of bnt_ord and bnt_snp at 4 trackers and 2 chains | proved | proved by k-induction (depth 8) | `make formal` |
| line and branch coverage of the RTL, after exclusions | 90% each | 99.7% of lines, 98.8% of branches | `make coverage` |
| mutants, 30 one-line RTL faults (deliberate test bugs) | each caught or proved equivalent, at most two waived | 28 caught, rows 12 and 13 survive and are waived | `make mutants-ci` |

Line rate against home latency, aligned bursts, no snoops (`make -C dv/tb sweep`):

| home latency L (cycles) | 20 | 40 | 80 | 120 | 160 |
| --- | --- | --- | --- | --- | --- |
| lines per cycle | 0.998 | 0.997 | 0.995 | 0.949 | 0.731 |

Synthesis of the full design at 425 MHz (2.353 ns), ASAP7 slow corner (SS, RVT cells; the
register-file macro has one Liberty file, which stands in for the slow corner), before
placement, `make synth`:

| figure | value |
| --- | --- |
| cells | 251,906, of them 39,810 registers and 9 fakeregfile_128x64 macros |
| area, macros included | 35,831 um2 |
| worst setup slack | -76 ps (target 0, missed) |
| total negative slack | -2.39 ns |

| unit | cells | worst slack (ps) | worst path |
| --- | --- | --- | --- |
| bnt_ord | 4,326 | -76 | relaxed-pick arbiter pointer, from the registered pick |
| (inputs) | | -7 | i_hp_rsp_tag to the chain-head update (starved commit in the grant's cycle) |
| bnt_trk | 16,102 | 3 | release pick |
| bnt_axi_in | 9,225 | 15 | read splitter line-address increment |
| bnt_buf | 1,954 | 16 | merge arbiter pointer |
| bnt_req | 1,249 | 39 | request pick from the chain heads |
| bnt_csr | 1,856 | 234 | |
| bnt_rd | 2,953 | 317 | |
| bnt_snp | 2,154 | 1,254 | |

Two attempts at the failing paths took the worst slack from -267 ps to -110 ps and then to
-76 ps. The remaining miss is in the known-issues list. Placement and routing have not been
run.

## Known issues

The list is [dv/known_issues.txt](dv/known_issues.txt), a line and a reason each, covering
failing tests, missed targets and parts not built yet.
