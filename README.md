# Cornsilk-RedBox

Cornsilk-RedBox is a cut-through HSR RedBox forwarding engine (IEC 62439-3). It joins a
non-redundant interlink LAN and a local host to a zero-recovery-time HSR ring through two 1 Gb/s
ring ports. Every port is an 8-bit AXI4-Stream pair on one 333 MHz clock, and firmware drives the
block through a 32-bit AXI4-Lite slave. The RTL is hand-written Verilog-2005 and targets ASAP7.

```
 s_ring_a -> ingress 0 --+                                 +-> queue 0 -> editor 0 -> m_ring_a
 s_ring_b -> ingress 1 --+--- header / end-of-frame ops ---+   (16 KiB, express + normal)
 s_inter  -> ingress 2 --+            |                    +-> queue 1 -> editor 1 -> m_ring_b
 s_host --+-> ingress 3 -+      lookup engine              +-> queue 2 -> editor 2 -> m_inter
 sup tx --+        |        classifier and policers        +-> queue 3 -> editor 3 -> m_host
                   |        fixed HSR rules                     ^
                   |        sequence history table              |
                   |        node and proxy tables               |
                   +---- 32-bit words ----> 4x4 calendar crossbar
 s_axil <-> registers, counters, table windows, interrupts (irq)      sup rx <- ring inputs
```

## Features

- Four ports: ring A, ring B, interlink and host, 8-bit AXI4-Stream with a bad-FCS flag in `tuser`.
- Ingress parsing of the first 24 bytes, HSR tag, path and LSDU size checks, runt drop, truncation
  past 1,536 bytes, and length prediction for interlink IPv4, IPv6, ARP, GOOSE, SV, PTP and 802.3
  frames so that they cut through with a correct LSDU size.
- A shared lookup engine with one op every other cycle, granted from the requests of the cycle
  before, and the decision 7 cycles after issue, applying the fixed HSR forwarding rules, the mode
  bits and the reboot interval.
- Sequence history table of 4 x 256 skewed slots and an 8-entry stash, three 64-bit bitmaps per
  source (forward, interlink, host), a fixed 8-stage read-modify-write pipeline with full bypass,
  per-port pending records committed or cleared at the frame's end, and an aging sweep.
- Table rows from one non-linear mix of the MAC (four rounds of a 4-bit S-box and a rotation
  diffusion), so that blocks of sequential or strided addresses spread like random ones.
- Node table (256 entries in 4 x 128 slots) and proxy table (512 entries in 4 x 256 slots) with
  learning, per-proxy sequence counters seeded from our own counter, provisional proxies, and
  aging sweeps that take precedence over relocation and the proxy walk after 16 cycles of waiting.
- A 4x4 crossbar on a fixed Latin-square calendar, 2.7 times line rate per pair, with no arbitration.
- Per output, 16 KiB of paged buffer with express and normal queues, page quotas, admission by
  reservation, cut-through for frames that may leave early and store-and-forward for the rest.
  Admission results go back to the history, so a refused output never costs a twin.
- Egress editors for tag insertion, removal, padding, error marking and prediction mismatch, and a
  reset marker beat on every output after reset.
- A match-action classifier of 32 ternary rules over a 128-bit key, with egress mask, express
  class, host copy, skip duplicate discard and drop actions, per-rule frame, byte and policed
  counters, and a committed and a peak token bucket per rule in egress wire bytes.
- Supervision frames for this node and every live proxy each supervision interval, injected into
  the host input between host frames, and supervision reception into the node table (ports seen,
  last seen, RedBox MAC).
- AXI4-Lite registers with rule and policer staging, node, proxy and history table windows, 112
  event counters, 96 rule counters and a level interrupt. The C register header carries the
  firmware calls `rule_write`, `police_set`, `forget_set`, `node_read` and `mode_set`.

The interface is specified in [doc/interface.rst](doc/interface.rst). The microarchitecture is in
[doc/architecture.rst](doc/architecture.rst), and the review of the plan in
[doc/design_review.rst](doc/design_review.rst). The C register header is
[sw/crs_regs.h](sw/crs_regs.h).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, the include file `crs_defs.vh`, the file lists `crs_redbox.f` (synthesis) and `sim_models.f` (our own simulation models of the ASAP7 fakeram macros and of the ICGx1 clock gate cell in `rtl/macros/`), lint waivers |
| `dv/` | testbenches, BFMs, reference model, bound checkers and cover points, test lists, scapy cases in `dv/tests/cases/`, mutation scripts and table, gate-level benches in `dv/gates/` |
| `model/` | Murphi models of duplicate discard and of the history pipeline |
| `formal/` | SymbiYosys proof of the history pipeline and checks of the op issue waits |
| `syn/` | flow configuration and constraints |
| `sw/` | C register header |
| `doc/` | specification, microarchitecture and design review |

## Building and testing

The test command is `bash .ci/run`. It installs the Debian packages it needs (`tshark`, `rumur`,
`python3-scapy`), checks for the tools of the machine image (Verilator 5.052, Yosys with
`read_slang`, slang, sby, Icarus Verilog), and runs these targets:

| Target | Runs | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, each waiver with its reason in `rtl/lint_waivers.vlt` | yes |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net | yes |
| `make test` | builds every bench once with line and cover-point coverage and runs every line of `dv/tests/*.list` with assertions on, from random initial state, and checks every output pcap with tshark | yes |
| `make coverage` | merges the coverage data that `make test` left, and fails on a file of `rtl/` under 90% of its lines or branches, an exclusion in `dv/tests/coverage_exclusions.txt` without a reason, a listed test without data, or an unhit cover point of the test plan | yes |
| `make mutants` | runs the mutants of `dv/mutants/mutants.tsv` against their tests | yes |
| `make formal` | SymbiYosys proof of the history pipeline at small sizes, with a time-out of 420 s per task, bounded checks of the header and supervision op issue waits, and a bounded check of the node and proxy sweep's row bound | yes |
| `make placement` | places named and random populations of 768 sources in the history, node and proxy tables with the specification's hash and rules (`dv/model/crs_placement.py`), fails on a refused entry or a stash overwrite in a named population, and lists the study populations that overwrite as a known issue | yes |
| `make model` | Murphi models through rumur | no |
| `make synth` | ASAP7 synthesis with the slang frontend and OpenSTA at the slow corner | no |
| `make pnr` | the stock OpenROAD flow through routing, unit by unit with `TOP=` and `RTL_LIST=` | no |
| `make gates` | the routed netlist of each unit with a bench in `dv/gates/` (editor, crossbar, egress queue, ingress, register block, classifier, policers, history, node and proxy tables, lookup engine) against its RTL in Icarus, from X, under random traffic; `GATE_NETLIST=` with one `TOP=` takes another netlist, such as a unit's synthesized one | no |
| `make gates-top` | the synthesized full netlist from X in Icarus, and beside it top-bench tests in Verilator on the same netlist flattened by Yosys into the cells' Liberty functions, without the bound checkers | no |

CI prints one line per check and ends with `N passed, N failed`. The last full run, on an 8-core
machine on the RTL that ends a cut-through frame shorter than its prediction at its own last byte,
took 42 minutes and ended with 333 passed and 0 failed. It passed lint, elab, formal, placement, all
271 tests, coverage (99.5% of lines, 99.4% of branches, every cover point hit) and all 57 mutant
rows (48 killed, 7 proved equivalent and 2 waived, the four planted rows among the killed). Test
logs are in
`build/test/<bench>_<test>_<seed>/`, and tests listed in `dv/tests/known_issues.list` run without
failing CI.

## Measured results

Latency is measured from byte 0 accepted at an input to byte 0 offered at an output, at line rate
with the output idle. The target is 96 cycles. The figure depends on the arrival phase of a frame,
which is the cycle of byte 0 within the crossbar calendar and the lookup issue slots (8 start
offsets) and the place of byte 0 in the 3-in-8 byte pacing (3 places). The two latency tests send
every frame kind at all 24 phases and print the worst case over them beside the figure at phase 0,
in which each frame starts at offset 0 with the pacing of an idle MAC.

| Path | Worst of 24 phases (cycles) | Phase 0 (cycles) | Target | Measured by |
|---|---|---|---|---|
| ring to ring | 83 | 82 | 96 | `make test` (`latency_ring`) |
| ring to interlink | 84 | 83 | 96 | `make test` (`latency_ring`) |
| ring to host | 84 | 83 | 96 | `make test` (`latency_ring`) |
| interlink to ring, predicted types | 84 | 83 | 96 | `make test` (`latency_inter_ring`) |
| interlink to ring, unknown length, 66 / 306 / 1,006 bytes out | 171 / 811 / 2,677 | 168 / 808 / 2,676 | 96, known miss | `make test` (`latency_inter_ring`) |
| host to ring, 66 / 506 bytes out | 171 / 1,344 | 170 / 1,343 | held by design | `make test` (`latency_inter_ring`) |
| host to interlink, 60 / 500 bytes out | 171 / 1,344 | 168 / 1,340 | held by design | `make test` (`latency_inter_ring`) |

Other figures, with the target that measured each:

| Figure | Value | Measured by |
|---|---|---|
| minimum frames at line rate on all four ports, no output oversubscribed (A to B, B to A, interlink to host, host to interlink) | no drop, every frame delivered, every output busy 0.2679 of 58,240 cycles with `tvalid`, 0.375 on the wire (3 in 8) | `make test` (`line_rate_pairs`) |
| the same with twins of every ring frame on both ring ports | no drop, every frame delivered once, ring outputs 0.1339 (each carries half its input's frames), interlink and host 0.2679 | `make test` (`line_rate_twins`) |
| minimum frames at line rate on all four ports, three outputs oversubscribed | every drop counted as `DROP_NORMAL` at the oversubscribed outputs (372, 372, 354 and 0 at A, B, interlink and host) | `make test` (`line_rate_all`) |
| express latency, three policed express flows of 60-byte frames (ring A, ring B, interlink) to the host output, normal traffic at line rate on every input | measured maximum 1,630, 1,490 and 1,486 cycles against a bound D of 10,979 cycles for each flow, no express drop | `make test` (`express_latency_60`) |
| express latency, the same flows with 200-byte frames in bursts of three | measured maximum 3,236, 3,094 and 2,693 cycles against a bound D of 10,979 cycles for each flow, no express drop | `make test` (`express_latency`) |
| express latency at its worst case: 1,536-byte normal frames at line rate from three inputs into the host output, which drains with a MAC's gap, and three express flows (ring A, ring B, interlink, sigma 925 bytes, rho 0.005 bytes per cycle, C at line rate, `MAXF_EXP` 60) whose full buckets reach the output 5 cycles after it chose a maximum normal frame, in three rounds | measured maximum 9,591 cycles for each flow against a bound D of 10,221 cycles, a margin of 630 cycles, less than the 4,160 cycles one more normal frame adds | `make test` (`express_worst`) |
| express frames shorter than their prediction: 12 interlink frames of 60 bytes that claim 1,500 (IPv4 total length 1,486) as one policed express flow to ring output A with `MAXF_EXP` 60, and 4 PTP frames from ring B as a second express flow to A (sigma 925 bytes, rho 0.005 bytes per cycle, C at line rate), A always ready | the 11 interlink frames the policer passes leave A as 66 bytes with `tuser` set (`M_i` 90 wire bytes), `PRED_MISMATCH` 11; measured maximum 81 cycles (interlink flow) and 82 cycles (ring flow) against a bound D of 7,505.6 and 7,339.1 cycles, computed without the doubling for frames sent again, so tighter than the specification's | `make test` (`express_short_pred`) |
| the same two kinds of express flow to A (12 interlink frames of 60 bytes that claim 1,500, and 8 PTP frames from ring B) beside 1,500-byte host frames and 100-byte ring frames that keep the normal queue of A busy, A draining with a MAC's gap | every express frame at A within its `M_i` (90 and 84 wire bytes), `PRED_MISMATCH` and `TX_ERR` of A 11 each; measured maximum 490 cycles (interlink flow) and 3,885 cycles (ring flow) against the same tighter bound D | `make test` (`pred_short_bound`) |
| the same test against a copy of the design in which an output that has just sent an express frame chooses one normal frame ahead of the queued express frames (deliberate test bug p01 of `dv/mutants/planted.tsv`) | fails: the checker assertion `a_express_first` stops the run, and with the egress queue checker left out the test's own check measured 26,231 cycles for every flow against D of 10,221 | `make mutants` (p01), and one run by hand without the checker |
| stale node and proxy entries read through the table windows with every input at its highest op rate (supervision frames at line rate on A and B, the interlink at line rate, the host at a byte per cycle) | removed at most 249 cycles (node) and 473 cycles (proxy) after their forget time, against the bounds of 24,700 and 48,400 cycles, never early | `make test` (`sweep_stale`) |
| node and proxy sweep starved by relocation in every idle slot, back-to-back proxy walks and table reads, with frames on all four inputs | last of 16 watched proxies removed 5,618 and 5,672 cycles after expiry (seeds 1 and 2) against 23,600 for that load; the RTL before the sweep precedence removed only 7, 5 and 7 of 16 in that time (seeds 1 to 3) | `make test` (`lookup sweep_starve`) |
| strict priority at a busy host output, express and normal frames from every input | 52 express frames, 51 of them behind a frame on the wire (longest wait 1,024 cycles), no normal frame chosen while an express frame was queued | `make test` (`express_priority`) |
| strict priority at every output, every output offered three times its rate | 45, 50, 49 and 60 choices at A, B, interlink and host in which an express frame was surely queued, each of them express; 2 to 5 open choices per output | `make test` (`express_priority_all` seed 1) |
| event and rule counters with every event line pulsing each cycle and back-to-back register reads | longest wait of a counter word between merges 477 cycles, against the 480 that size its pending count | `make test` (`counters stress`) |
| 768 sources on a 64-node ring, 1% loss and 1% FCS corruption on the block's links | no frame delivered or forwarded twice, none lost, history stash high-water 8 of 8, no stash overwrite | `make test` (`ring_768`) |
| the same with the sources in twelve blocks of 64 sequential MACs, and with random MACs | no frame delivered or forwarded twice, no stash overwrite, every source held once; stash high-water 4 of 8 (blocks) and 5 of 8 (random) | `make test` (`ring_768_grid`, `ring_768_random`) |
| 768 sources learned at the top from each named population (below), 256 into the node table and 512 into the proxy table | every history slot equal to the reference model's placement, stash high-water equal to the model's, no `STASH_OVF`, no `PROXY_REFUSED`, `NODE_REFUSED` only past the 256-entry limit | `make test` (`fill_*`) |
| time from reset to `tready` and `STATUS.init_done` | 258 and 261 cycles | `make test` (`reset_sources_active`) |
| full design synthesis, ASAP7 slow corner, 3.0 ns | 300,175 cells, 93,402.3 µm² with 49 fakeram7 macros and 151 clock gates, worst setup slack +206.0 ps (`rst_n` to `s_inter_tready`) and +595.7 ps into a flop (ring A `tvalid` into the ingress's end records), worst hold slack with ideal clocks -108.1 ps (output flops to the output ports, which must hold to 200 ps) and -2.2 ps into a macro (queue 0 into its frame-link macro), left to the clock tree and hold repair of layout | `make synth` |
| the same netlist at the fast corner, ideal clocks | worst hold slack -154.8 ps to an output (`irq`) and -51.9 ps into a flop or macro (queue 0 into its frame-link macro, which has a 50 ps hold time), left to layout as above; from `rst_n` +181.9 ps of hold into a flop, and +1,048.8 ps of setup at the slow corner | OpenSTA on the netlist of `make synth` with the BC libraries |
| editor layout | 1,781 cells with 492 hold buffers, every net routed, 0 DRC violations, setup +205.2 ps (WC) and +365.4 ps (BC), hold +88.0 ps (WC) and +11.2 ps (BC), 2.0 GB and 11 minutes with 4 threads | `make pnr TOP=crs_egress_editor` |
| editor netlist from X, routed | every control output known from the first cycle after reset, and 74,967 beats from 400 frames equal to the RTL's | `make gates TOP=crs_egress_editor` |
| egress queue layout | 16,550 cells with 6,484 hold buffers, every net routed, 0 DRC violations, setup +198.4 ps (WC) and +916.4 ps (BC), hold +106.9 ps (WC) and +2.7 ps (BC), 8.4 GB and 33 minutes with 4 threads | `make pnr TOP=crs_egress_queue` |
| egress queue netlist from X, routed | every control output known from the first cycle after reset, and 11,001 words from 375 frames (258 admitted, 117 refused, 8 sent again) equal to the RTL's | `make gates TOP=crs_egress_queue` |
| ingress layout | 33,424 cells with 13,674 hold buffers, every net routed, 0 DRC violations, setup +312.4 ps (WC) and +414.7 ps (BC), hold +99.2 ps (WC) and +9.7 ps (BC), 9.8 GB and 45 minutes with 4 threads | `make pnr TOP=crs_ingress` |
| ingress netlist from X, routed | every control output known from the first cycle after reset, and 1,144 ops and 52,914 crossbar words from 600 frames equal to the RTL's | `make gates TOP=crs_ingress` |
| crossbar layout, constraints before the port contract | routed, 0 DRC violations, setup +1,732.0 ps, hold +23.4 ps, no hold buffer | `make pnr TOP=crs_xbar` |
| crossbar netlist from X, constraints before the port contract | every control output known from the first cycle after reset, and 89,761 words over 40,000 cycles with a reset in mid-traffic equal to the RTL's | `make gates TOP=crs_xbar` |
| synthesized full netlist from X | every control output known from the first cycle after each of two resets, the reset marker first on every output, register reads at their reset values, 9,633 beats | `make gates-top` (Icarus step) |
| synthesized full netlist, flattened by Yosys into the cells' Liberty functions with the clock gates and macros kept as our models, in the top bench without the bound checkers | `top reset_marker 1` and `top line_rate_all 1` pass, with their expected values from the reference model; flattening 328 s and 3.3 GB, Verilator build 1,354 s and 3.6 GB, the tests 11 s and 97 s | `make gates-top` (Verilator step) |
| history pipeline proof | no lost update under same-key contention and two keys in one set, bounded at depth 13 from any consistent table of 2 ways x 2 rows with a 2-entry stash; stash hit and relocation reached at step 6, insert at step 8, overflow at step 9, an answer after relocation at step 13; 21 to 100 s on 2 cores, with the table hash of this release (95 s in a loaded run) | `make formal` |
| op issue waits | a header op issues within 40 cycles of byte 23 (bounded, depth 52) and a supervision op within 66 cycles of leaving its queue (bounded, depth 70), on the lookup arbiter and the supervision op merge with the ingress op queues modelled; no op is granted from a request sample it no longer presents | `make formal` |
| node and proxy sweep row bound | a due row of a 2-row table with the walk and an 8-entry stash is finished within 16 cycles plus 5 per removal and 3 per hold cycle, with ops, table reads and idle slots free in every slot; bounded at depth 48 (24 clock cycles) | `make formal` |
| line and branch coverage over every bench | every file of `rtl/` at 90% or more, 99.5% of lines (2,832 of 2,845) and 99.4% of branches (1,415 of 1,424) in all, every cover point of the test plan hit | `make coverage` |
| Murphi models | duplicate discard, 1,017,711 states, and history pipeline, 844,604 states, no error | `make model` |

Table placement, from `make placement`: 768 sources of each named population inserted one by one
into the history table with relocation settled in between, and the first 256 and 512 of them into
the node and proxy tables. The old parity rows are given beside the mix for comparison.

| Population | History slots used per way, parity rows | Stash high-water, parity rows | Overwrites, parity rows | History slots used per way, mix | Stash high-water, mix | Overwrites, mix | Nodes or proxies refused, mix |
|---|---|---|---|---|---|---|---|
| ring_768 (64 nodes, 704 proxies 02:60:00:00:NN:II) | 256 241 130 134 | 8 | 0 | 243 226 187 109 | 3 | 0 | 0 |
| 12 blocks of 64 sequential MACs | 256 256 128 64 | 8 | 56 | 244 223 181 117 | 4 | 0 | 0 |
| 64 blocks of 12 | 256 256 128 128 | 1 | 0 | 245 222 187 108 | 7 | 0 | 0 |
| sequential under one OUI | 256 256 256 0 | 0 | 0 | 243 233 192 99 | 2 | 0 | 0 |
| stride 2 | 256 256 256 0 | 0 | 0 | 242 229 189 106 | 3 | 0 | 0 |
| stride 16 | 256 256 160 96 | 1 | 0 | 244 227 186 108 | 3 | 0 | 0 |
| stride 256 | 256 256 160 96 | 1 | 0 | 242 233 176 115 | 3 | 0 | 0 |
| random | 248 223 189 104 | 4 | 0 | 244 223 180 116 | 6 | 0 | 0 |

Over 1,000 structured populations (random blocks of MAC bits below bit 24) and 1,000 random ones,
the stash high-water is distributed as follows with the mix. The parity rows overwrote the stash in
130 structured populations (4,724 overwrites) and refused nodes in 14 and proxies in 2.

| Populations | 0 | 1 | 2 | 3 | 4 | 5 | 6 | 7 | 8 | Overwrote the stash | Refused |
|---|---|---|---|---|---|---|---|---|---|---|---|
| structured | 0 | 31 | 87 | 183 | 227 | 189 | 150 | 84 | 49 | 20 (28 overwrites, at most 4) | 0 |
| random | 0 | 24 | 123 | 189 | 226 | 182 | 122 | 84 | 50 | 16 (26 overwrites, at most 4) | 0 |

Each unit was also synthesized on its own with `make synth TOP=<unit> RTL_LIST=rtl/crs_redbox.f`,
in the same flow and at the same corner as the full design, under the port contract of
`syn/constraints.sdc` (inputs at 1,500 ps, outputs settled by 1,500 ps, `rst_n` at 1,000 ps into
every flop and every output it gates). The lookup engine contains
the history, node and proxy tables. A unit run keeps logic that the full design removes across unit
boundaries, and every ingress, queue and editor is synthesized as port 0, so the units add up to more
than the full design. The only input-to-output paths left are those that `rst_n` gates, each timed
from its 1,000 ps budget, and every other such path is registered.

| Unit (`TOP=`) | Cells per instance | Instances | Cells in the design | Worst setup slack | Measured by |
|---|---|---|---|---|---|
| `crs_ingress` | 20,482 | 4 | 81,928 | +449.8 ps (`rst_n` to `s_tready`) | `make synth TOP=crs_ingress` |
| `crs_lookup` | 150,637 | 1 | 150,637 | -28.9 ps, fails (`cfg_proxy_forget` into the proxy write buffer) | `make synth TOP=crs_lookup` |
| `crs_classifier` | 23,152 | 1 | part of `crs_lookup` | +1,039.0 ps | `make synth TOP=crs_classifier` |
| `crs_policer` | 17,783 | 1 | part of `crs_lookup` | +438.3 ps | `make synth TOP=crs_policer` |
| `crs_history` | 49,439 | 1 | part of `crs_lookup` | +94.5 ps | `make synth TOP=crs_history` |
| `crs_lookup_tables` | 57,086 | 1 | part of `crs_lookup` | -216.4 ps, fails (`now` through the age compare into a stash row gate enable) | `make synth TOP=crs_lookup_tables` |
| `crs_xbar` | 1,911 | 1 | 1,911 | +1,302.0 ps | `make synth TOP=crs_xbar` |
| `crs_egress_queue` | 10,433 | 4 | 41,732 | +431.1 ps (`in_src` into the page reservation) | `make synth TOP=crs_egress_queue` |
| `crs_egress_editor` | 1,250 | 4 | 5,000 | +395.9 ps (`rst_n` to `s_ready`) | `make synth TOP=crs_egress_editor` |
| `crs_csr` | 23,162 | 1 | 23,162 | +285.0 ps (`rst_n` to the AXI4-Lite readies) | `make synth TOP=crs_csr` |
| full design | | | 300,175 | +206.0 ps (`rst_n` to `s_inter_tready`) | `make synth` |

The ingress, queue and editor rows are from the final RTL with `rst_n` timed into every flop. In
those three runs the worst path from `rst_n` into a flop has +1,350.7 ps of setup slack (ingress) at
the slow corner, and +168.5 ps of hold slack (editor) at the fast corner with ideal clocks, when the
same netlists are timed by OpenSTA at each corner. The other rows were run from the branches of this
release's changes as they landed, and the history, node and proxy tables and the lookup engine from
the RTL with the new table hash and sweep. They were measured while `rst_n` still had a false path
to every flop data pin and have not been run again.

The lookup engine holds about half of the design (195,413 cells before its storage was reworked).
With `make synth TOP=<module> RTL_LIST=rtl/crs_redbox.f`, the classifier (`crs_classifier`) is
22,869 cells, mostly its 8,578 rule flops behind 64 clock gates, the ternary compare and the AND-OR
read-back. The policers (`crs_policer`) are 17,938 cells, mostly 4,239 flops behind 64 clock gates,
three AND-OR reads and the level banks' select. The node and proxy tables (`crs_lookup_tables`)
are 55,997 cells around 24 fakeram7 macros, and the history (`crs_history`) is 48,510 cells, of
which the stash's 2,184 flops keep a load enable each. Each egress queue keeps its page and frame
links in two fakeram7_256x32 macros, and its flops are mostly the four write contexts, the 256-bit
free page map and the four-word editor FIFO. The ingress is mostly its 64-word buffer of 36-bit
words and its four-entry op queue, which are flops by design. The register block keeps its event
and rule counters in one fakeram7_256x32 with 9-, 8- and 20-bit pending counts in flops (15,728 of
its cells, `make synth TOP=crs_csr_counters`).

## Known issues

Each line is a feature not built yet, a missed target or a weakness, with its reason.

- Interlink frames of an unknown length toward the ring, and every host frame, are held until complete and miss the 96-cycle target by design (figures above).
- The lookup engine is still the largest unit (unit table above). What remains in the classifier and policers is the ternary compare, the AND-OR reads (rule read-back, and the policer refill, debit and read-back) and the level banks' three-source select. A policer load cannot use the refill read, because the specification answers a load three cycles after acceptance. The history stash rows keep a load enable per flop: clock gates would cut `make synth TOP=crs_history` from 48,510 to 43,646 cells, but the history proof then needs `multiclock on`, and its bounded check no longer finishes within 420 s. The node and proxy tables keep their write buffers with the bypass merge, their stashes with age checks, and 988 read hold flops in the RAM wrapper.
- The port contract in `syn/constraints.sdc` adds up across a unit boundary (inputs at 1,500 ps, outputs settled by 1,500 ps and held to 200 ps, separate minimum and maximum delays) and has no timing exception. Under it two units fail `make synth TOP=<unit>` at the slow corner: `crs_lookup_tables` by -216.4 ps, from the `now` input through the age compare into the enable of a node stash row clock gate, and `crs_lookup` by -28.9 ps, from `cfg_proxy_forget` into the proxy write buffer (and -16.7 ps from `cfg_node_forget` into the table window). Both need the tick count and the forget times registered inside the tables, which is not done. `rst_n` is timed from its own 1,000 ps input budget (200 ps minimum) into every flop and into the ready and valid outputs that it gates without a flop in five places (ingress `s_tready`, editor `s_ready` and `m_tvalid`, the AXI4-Lite readies, the host input's ready), because no transfer may pass in the first cycle of a reset. That rests on the top level delivering `rst_n` from a register through buffers only, which is an assumption about the integration and not part of the specification. Both failing figures, and every row of the unit table other than the ingress, queue and editor, were measured while `rst_n` had a false path to every flop data pin, and have not been run again.
- `make pnr` runs unit by unit, because the full design is too large for a layout here. Under the present constraints the editor, the egress queue and the ingress are routed and met setup and hold at WC and BC on the final RTL, and their routed netlists passed `make gates` (figures above). Their hold repair takes many buffers. The 20 ps margin puts one behind nearly every enable flop, whose feedback path has about 3 ps of hold slack at BC against the 50 ps clock uncertainty, and a small unit must hold its outputs to 200 ps on a clock tree of about 60 ps, so `syn/hold_repair.tcl` lifts the resizer's limit of 20% of the instances. The final extraction gives the nets of the sparse queue layout half to two thirds of the capacitance that the repair estimated, and its flops clocked up to 38 ps earlier at BC than the repair assumed, which cost its outputs and its paths into the macros that much hold slack. The queue and the ingress therefore repair to 45 ps past zero, and hold buffers are 6,484 of the queue's 16,550 cells and 13,674 of the ingress's 33,424. The editor keeps the 20 ps margin, with 492 hold buffers in 1,781 cells. The queue ended with +2.7 ps of hold at BC and the ingress with +9.7 ps, having lost 35 ps between the repair after global routing and the final extraction, and the editor with +11.2 ps, so little margin is left. The editor layout is a new run with the same settings on the RTL that ends a cut-through frame shorter than its prediction at its own last byte. The queue and ingress layouts were not run again, because their RTL has not changed since. The crossbar layout in the figures above was routed under the constraints before the port contract and has not been run again, and the policer layout (stopped at 40% of its first detailed routing pass with 4,125 violations and 6.7 GB) has not been tried again. No unit with clock gates has been routed, and `make gates` needs each unit's routed netlist. The new gate benches passed on synthesized netlists (`GATE_NETLIST=`) with no mismatch for the history and the node and proxy tables on the final RTL, and for the register block, classifier and policers on the RTL before their read-back was registered; the lookup engine's bench has run only with its RTL in place of a netlist. Of the full design, only `make synth` and its timing at the fast corner were run again after that editor change, and `make gates-top` was not.
- The synthesized full netlist that passed its top-level tests (`make gates-top`, below) is that of the RTL before this release's changes (the netlist of `make synth` taken early in the work, 92,861 µm²). The final RTL's full netlist has been synthesized (300,175 cells, above) but not run. Gate-level runs use zero-delay cell models, so nothing checks races through a clock gate, and the Icarus check from X cannot compare the netlist with the RTL, because Icarus does not parse the RTL.
- The history proof is bounded at depth 13 and starts from any consistent small table, not from reset, with six fixed MACs, sequences within 8 of the watched one and no table reads. The rules for that starting state are written by hand and not proved. At depth 14 the check fails on an unreachable start (a valid stash entry whose own valid field is 0); two more assumptions pass it but take 474 s, over the 420 s limit. No property is proved unbounded, because abc pdr did not converge in five minutes. The sweep's pass bound (61,440 cycles) is derived for ring ports at line rate without table reads, and its 12-cycle wait is asserted in simulation only (`a_sweep_bound`).
- The counter bounds of the specification rest on the header and end op issue waits (40 and 58 cycles since the issue grant was registered) and on the supervision receiver's 134- and 66-cycle waits. `make formal` checks the header wait to depth 52 and the supervision issue wait to depth 70, on the lookup arbiter and the supervision op merge with the ingress op queues modelled (`formal/issue/crs_issue.sby`). The longest header wait the check finds grows with its depth, so the 40-cycle bound holds only to depth 52. The end op wait is not checked: under the harness's assumptions an end op waits 57 cycles at depth 60, the arbiter before the change failed its 56-cycle bound at step 58 as well, and a run with the bound at 58 to depth 62 did not finish. The 58-cycle bound rests on simulation (`a_eof_issue`), and the harness's assumptions are weaker than the block's environment. The checks assume admission results within 16 cycles of a header op's issue and write-buffer room that returns within 8 cycles, neither of which is proved. No wait is proved unbounded. The bound for a frame to count as queued moved from 48 to 50 cycles after byte 23 with the two cycles of the registered grant.
- The node and proxy removal bounds of the specification (24,700 and 48,400 cycles after the forget time) are derived by hand in the architecture notes from a row bound of 16 cycles, 5 per removal and 3 per hold cycle, and from the op rate the ports allow. `a_sweep_bound` asserts the row bound in simulation on every bench. `make formal` checks it only to depth 48 (24 clock cycles) on a 2-row table, where a copy without the precedence also passes, so it covers the start of a due row. The derivation counts four removals per row visit, and a stash entry that relocation moves into a slot the visit has just emptied can expire and be a fifth. The count over a pass has not been derived again. `lookup sweep_starve` paces the host at 60-byte frames, so the bound's case of 24-byte host frames is not measured, and `top sweep_stale` removes entries within a few hundred cycles, far inside the bounds. No node-table starvation test exists. For the history, a tick between two ops a few cycles apart cannot be placed from the ports, so the forget time of 1 in that window is tested only in the history bench (`history forget_flight`).
- Mutant m37 (policer refill order) is killed only by a checker assertion on the design's own order, while the specification leaves the refill phase free. m02 and m04 stay waived.
- `top sup_walk_swap` relies on forty holder proxies keeping the walk below a colliding set while four interlink frames pass. It checks that both swaps through the stash happened, not that the first came before the walk reached the set's rows.
- The supervision round checks loosen under traffic. A round settles only after output A has been idle for 200 cycles, so under constant traffic the sequence tolerances keep widening, and `sup_walk_epoch` runs its rounds 64 ticks apart for that reason. A proxy that changes within 600 cycles and two ticks of a round may or may not be in it, because the model forgets an aged proxy a few hundred cycles after the design does. The model takes round 0's proxy set when the reboot interval ends, so a test cannot predict the counters of proxies learned right after rounds start. Where a round's node frame was dropped, the check cannot tell which of the two rounds lost a proxy and credits either.
- The reference model decides queue admission exactly only at an output whose `tready` a test holds low, because it does not see frames leave. Elsewhere a near-full queue leaves the outcome open, and only the drop counters are checked against the missing frames. Its admission also assumes that a held output's head frame gives back at most two pages, which the specification does not state. `police_overlap` sends policed frames from all four inputs at once; about a quarter of its checks cannot be called within the specification's windows, and their outcome is taken from the outputs and only counted.
- The reference model passes an untagged ring frame shorter than 60 bytes to the interlink and host unpadded, where Egress editing pads every frame at those outputs to 60 bytes. No test sends such a frame, so the model and the design have not been compared on it.
- Counter reads under traffic are checked against the specification's counter timing bounds, with `TX_FRAMES` and `TX_ERR` counted from the output beats and the queue drops checked at the end of `counters_load`. `NODE_REFUSED` takes the 256-cycle bound of supervision ops for data frames too, because the bench cannot tell them apart. `PRED_MISMATCH`, `SUP_TX` and `SUP_RX` reads are only checked never to fall, `DROP_HELD_ERR` is bounded only in `trunc_counts`, no test that reads counters under traffic sends supervision frames, and interrupt status is bounded in the counter bench only. The counters' 480-cycle merge interval rests on the lookup issuing at most one op every other cycle and on the register read channel's pacing; both are asserted in simulation and not proved. A 32-bit wrap is driven in the counter bench for a byte counter only.
- `express_worst` comes within 630 cycles of the express bound on every flow, so one more maximum normal frame ahead of an express frame breaks it, but its seeds 1 and 2 have the same timing (the seed changes payload bytes only), and its margin assumes that the output serves express frames from different inputs in arrival order, which the specification leaves free. The bound's case of a frame sent again after a prediction mismatch, which takes its output twice, is in the specification but no test builds it. The planted wrong frame choice (p01) is stopped first by the checker assertion `a_express_first`, so the test's own bound check failing it was shown in one run by hand without the checker. `express_priority_all` checks strict priority at every output, except the frame after an output's reset beat, and takes frames outside the model (supervision frames) as normal. Since the queued-by times of 50 and 96 cycles are upper bounds, an egress that queues frames late but within them is not caught.
- An output idles 7 to 20 cycles between frames while it chooses the next one after the last beat. A backlogged output whose sink takes bytes with no inter-frame gap loses about 5% of its rate, which is why `line_rate_all` drops frames at its oversubscribed outputs beyond the oversubscription alone; a MAC's gap of about 64 cycles hides it. A dropped or kept frame right behind another waits for the page walker, and an output then stayed idle up to 39 cycles after a last beat (`egress priority` seed 2). Minimum-size frames are not affected.
- The model places history entries slot by slot only in `hist_stash_victim`, where relocation settles between frames. Elsewhere it counts a stash overwrite only within a set whose sources share all four rows, so an overflow across several sets is checked against the design only in `history stash_victim` and `hist_stash_victim`. Ties between entries of equal age are left free by the specification and not tested.
- A seed fixes every value a test and its port models draw, but a test that waits for the design goes on at a cycle the design sets, so time-dependent results (policer refill in `cls_random_police`) can still move with latency; that test keeps one empty policer per round, on a rule with one field. `ring_768` reaches 8 of the stash's 8 entries under its present ring streams, with no overwrite and no margin, and needs up to about 470 s on a loaded machine (each test has 900 s).
- Pending-twin losses occur naturally only when twins arrive within a frame time of each other. In the 768-source ring test the ring geometry keeps twins far apart, so the rule is exercised by the directed tests.
- A stale node or proxy entry counts toward the 256 or 512 limit until the sweep removes it, at most one sweep pass later, as the specification states.
- Repeated code left in the RTL: the node and proxy hashed-table instances and their first-read capture registers in `crs_lookup_tables.v` stay separate, the rule register addresses and the action field mask are declared in both `crs_csr.v` and `crs_csr_staging.v` or `crs_csr_regs.v`, and the six fakeram7 models in `rtl/macros/` differ only in widths. The hold checks of gated banks in the classifier checker sample on the falling edge; a small Verilator case points to `$past` of a net from an unpacked-array port, not to the clock gate, as the reason the rising-edge form failed.
- About 2% of source populations still overwrite the history stash at 768 sources: 20 of 1,000 structured and 16 of 1,000 random populations in `make placement`, at most 4 overwrites each, none of them a named population. This is a limit of the specification's relocation rule (a stash entry trades places only with an older candidate), because an ideal random hash gives the same rate, so the target of 768 sources with no stash overflow is missed for those populations. A one-step look-ahead relocation (a candidate moves into a free slot of its own, and the stash entry takes the slot it left) removed every overwrite in the study and kept the high-water at 5 or below, but it is not built. `make placement` lists these populations as a known issue and does not fail on them.
- The m50 equivalence proof assumes that equal MACs give equal rows on both sides of its miter. Both sides use the same combinational hash, so the assumption excludes no behaviour, but without it the induction did not finish in 1,500 s with the mix.
- Every way takes its row from one shared permutation of the MAC, so a set of MACs that share all four rows can be built by running the mix backwards. The tests use this to fill sets on purpose. A source population chosen to collide would fill the stash the same way.
- The ingress word wait of 73 cycles and the first-word wait of 47 cycles after byte 23 (`a_word_wait`, `a_first_word_wait`) are derived for a frame alone or behind frames decided early. Each output takes exactly the host's word rate, so back-to-back host frames behind a header op that waited the asserted 40 cycles keep that lag, and a first word can then leave 50 to 53 cycles after byte 23. For 24-byte host frames the same lag delays the end op, which waits for the admission results, so the 40-, 47- and 58-cycle issue bounds rest on each other without a closed derivation. Simulation has not reached the case: the longest waits seen on the host input are 6 cycles for a header op, 23 for an end op and 35 for a word (24-byte frames back to back beside line-rate traffic and table reads, in a directed run).
- The host input holds `tready` low for up to three cycles just after the first byte of a host frame behind frames whose lengths are not whole words, so that its words never outrun the crossbar. `top sup_host_back_to_back` uses `TICK` 20 and host frames to the interlink only, because the testbench's round model mispredicts rounds that wait for host frame boundaries; `top host_sup_wait` runs the case with `TICK` 10 and frames to A, B and the interlink, with its round start times and counts unchecked for that reason.
