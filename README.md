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
- A shared lookup engine with one op every other cycle and the decision 7 cycles after issue,
  applying the fixed HSR forwarding rules, the mode bits and the reboot interval.
- Sequence history table of 4 x 256 skewed slots and an 8-entry stash, three 64-bit bitmaps per
  source (forward, interlink, host), a fixed 8-stage read-modify-write pipeline with full bypass,
  per-port pending records committed or cleared at the frame's end, and an aging sweep.
- Node table (256 entries in 4 x 128 slots) and proxy table (512 entries in 4 x 256 slots) with
  learning, per-proxy sequence counters seeded from our own counter, and provisional proxies.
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
| `dv/` | testbenches, BFMs, reference model, bound checkers and cover points, test lists, scapy cases in `dv/tests/cases/`, mutation scripts and table, gate-level bench in `dv/gates/` |
| `model/` | Murphi models of duplicate discard and of the history pipeline |
| `formal/` | SymbiYosys proof of the history pipeline |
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
| `make formal` | SymbiYosys proof of the history pipeline at small sizes, with a time-out of 420 s per task | yes |
| `make model` | Murphi models through rumur | no |
| `make synth` | ASAP7 synthesis with the slang frontend and OpenSTA at the slow corner | no |
| `make pnr` | the stock OpenROAD flow through routing, unit by unit with `TOP=` and `RTL_LIST=` | no |
| `make gates` | the routed netlist of each unit with a bench in `dv/gates/` (editor, crossbar, egress queue) against its RTL in Icarus, from X, under random traffic | no |

CI prints one line per check and ends with `N passed, N failed`. On an 8-core machine, with a full
synthesis running beside it, the last whole run took 41 minutes and ended with 255 passed, 1 failed:
`make coverage` failed because the clock gate wrapper had no coverage data and a new cover point
was missing from the test plan. Both were fixed after that run, and `make coverage` then passed on
the same data; the whole run was not repeated. Test logs are in
`build/test/<bench>_<test>_<seed>/`, and tests listed in `dv/tests/known_issues.list` run without
failing CI.

## Measured results

Latency is measured from byte 0 accepted at an input to byte 0 offered at an output, at line rate
with the output idle. The target is 96 cycles.

| Path | Measured (cycles) | Target | Measured by |
|---|---|---|---|
| ring to ring | 80 | 96 | `make test` (`latency_ring`) |
| ring to interlink | 79 | 96 | `make test` (`latency_ring`) |
| ring to host | 80 | 96 | `make test` (`latency_ring`) |
| interlink to ring, predicted types | 80 | 96 | `make test` (`latency_inter_ring`) |
| interlink to ring, unknown length, 66 / 306 / 1,006 bytes out | 168 / 808 / 2,676 | 96, known miss | `make test` (`latency_inter_ring`) |
| host to ring, 66 / 506 bytes out | 170 / 1,343 | held by design | `make test` (`latency_inter_ring`) |

Other figures, with the target that measured each:

| Figure | Value | Measured by |
|---|---|---|
| minimum frames at line rate on all four ports, no output oversubscribed (A to B, B to A, interlink to host, host to interlink) | no drop, every frame delivered, every output busy 0.2679 of 58,240 cycles with `tvalid`, 0.375 on the wire (3 in 8) | `make test` (`line_rate_pairs`) |
| the same with twins of every ring frame on both ring ports | no drop, every frame delivered once, ring outputs 0.1339 (each carries half its input's frames), interlink and host 0.2679 | `make test` (`line_rate_twins`) |
| minimum frames at line rate on all four ports, three outputs oversubscribed | every drop counted as `DROP_NORMAL` at the oversubscribed outputs (372, 372, 354 and 0 at A, B, interlink and host) | `make test` (`line_rate_all`) |
| express latency, three policed express flows of 60-byte frames (ring A, ring B, interlink) to the host output, normal traffic at line rate on every input | measured maximum 1,421, 1,297 and 1,441 cycles against a bound D of 23,284 cycles for each flow, no express drop | `make test` (`express_latency_60`) |
| express latency, the same flows with 200-byte frames in bursts of three | measured maximum 3,015, 2,535 and 3,051 cycles against a bound D of 23,284 cycles for each flow, no express drop | `make test` (`express_latency`) |
| strict priority at a busy host output, express and normal frames from every input | 61 express frames, 60 of them behind a frame on the wire (longest wait 1,215 cycles), no normal frame chosen while an express frame was queued | `make test` (`express_priority`) |
| event and rule counters with every event line pulsing each cycle and back-to-back register reads | longest wait of a counter word between merges 476 cycles, against the 480 that size its pending count | `make test` (`counters stress`) |
| 768 sources on a 64-node ring, 1% loss and 1% FCS corruption on the block's links | no frame delivered or forwarded twice, none lost, history stash high-water 7 of 8, no stash overwrite | `make test` (`ring_768`) |
| time from reset to `tready` and `STATUS.init_done` | 258 and 261 cycles | `make test` (`reset_sources_active`) |
| full design synthesis, ASAP7 slow corner, 3.0 ns | 295,742 cells, 92,927 µm² with 49 fakeram7 macros and 151 clock gates, worst setup slack +1,091.5 ps (node table row register into a stash row), worst hold slack with ideal clocks -8.1 ps (editor output flops to the output ports, which are timed against the neighbours' 50 ps clock latency) and -2.2 ps (queue flops into the page-link macros), both left to the clock tree and hold repair of layout | `make synth` |
| editor layout, with the ports timed against the ideal clock | routed, 0 DRC violations, setup +965.9 ps, hold +1.2 ps | `make pnr TOP=crs_egress_editor` |
| editor netlist from X, the editor before the frame hand-off change | every control output known from the first cycle after reset, and 75,651 beats equal to the RTL's | `make gates TOP=crs_egress_editor` |
| crossbar layout | routed, 0 DRC violations, setup +1,732.0 ps, hold +23.4 ps, no hold buffer | `make pnr TOP=crs_xbar` |
| crossbar netlist from X | every control output known from the first cycle after reset, and 89,761 words over 40,000 cycles with a reset in mid-traffic equal to the RTL's | `make gates TOP=crs_xbar` |
| history pipeline proof | no lost update under same-key contention and two keys in one set, bounded at depth 13 from any consistent table of 2 ways x 2 rows with a 2-entry stash; stash hit and relocation reached at step 6, insert at step 8, overflow at step 9, an answer after relocation at step 13; 21 to 100 s on 2 cores | `make formal` |
| line and branch coverage over every bench | every file of `rtl/` at 90% or more, 99.5% of lines (2,827 of 2,840) and 99.3% of branches (1,387 of 1,397) in all, every cover point of the test plan hit | `make coverage` |
| Murphi models | duplicate discard, 1,017,711 states, and history pipeline, 844,604 states, no error | `make model` |

Each unit was also synthesized on its own with `make synth TOP=<unit> RTL_LIST=rtl/crs_redbox.f`,
in the same flow and at the same corner as the full design. The lookup engine contains the history,
node and proxy tables. A unit run keeps logic that the full design removes across unit boundaries,
and every ingress, queue and editor is synthesized as port 0, so the units add up to more than the
full design.

| Unit (`TOP=`) | Cells per instance | Instances | Cells in the design | Worst setup slack | Measured by |
|---|---|---|---|---|---|
| `crs_ingress` | 20,262 | 4 | 81,048 | +1,365.3 ps | `make synth TOP=crs_ingress` |
| `crs_lookup` | 146,012 | 1 | 146,012 | +419.6 ps | `make synth TOP=crs_lookup` |
| `crs_xbar` | 1,911 | 1 | 1,911 | +1,852.0 ps | `make synth TOP=crs_xbar` |
| `crs_egress_queue` | 10,228 | 4 | 40,912 | +1,015.0 ps | `make synth TOP=crs_egress_queue` |
| `crs_egress_editor` | 1,443 | 4 | 5,772 | +1,597.7 ps | `make synth TOP=crs_egress_editor` |
| `crs_csr` | 23,295 | 1 | 23,295 | +1,635.4 ps | `make synth TOP=crs_csr` |
| full design | | | 295,742 | +1,091.5 ps | `make synth` |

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
- The lookup engine is still the largest unit (unit table above). Rule and policer banks and the node and proxy stash rows sit behind clock gates, the proxy walk's marks live in the proxy RAM, and the counters moved to a RAM macro. What remains in the classifier and policers is the ternary compare, the AND-OR reads (rule read-back, and the policer refill, debit and read-back) and the level banks' three-source select. A policer load cannot use the refill read, because the specification answers a load three cycles after acceptance. The history stash rows keep a load enable per flop: clock gates would cut `make synth TOP=crs_history` from 48,510 to 43,646 cells, but the history proof then needs `multiclock on`, and its bounded check no longer finishes within 420 s. The node and proxy tables keep their write buffers with the bypass merge, their stashes with age checks, and 988 read hold flops in the RAM wrapper.
- The clock gates of the classifier and policer banks were not part of the independent review of this release's architecture changes, and no unit with clock gates has been laid out, so their clock tree, skew and hold are not checked. Verilator's concurrent assertions see a gated register's value after its clock edge, so the checkers' hold assertions on gated banks sample on the falling edge.
- `make pnr` runs unit by unit, because the full design is too large for a layout here. The crossbar and the editor are routed; the editor's last layout used the constraints before the ports were timed against the neighbours' 50 ps clock latency, and was only re-timed with them. The egress queue's layout gets through clock tree synthesis at 25% utilization, but its routing has not finished, and its register clock tree, 290 to 440 ps deep, costs about 1,600 hold buffers against the 50 ps latency. The ingress has not been routed, and the synthesized full netlist has not run a top-level test. `make gates` needs each unit's routed netlist.
- The history proof is bounded at depth 13 and starts from any consistent small table, not from reset, with six fixed MACs, sequences within 8 of the watched one and no table reads. The rules for that starting state are written by hand and not proved, and no property is proved unbounded, because abc pdr did not converge in five minutes. The sweep's pass bound (61,440 cycles) is derived for ring ports at line rate without table reads, and its 12-cycle wait is asserted in simulation only (`a_sweep_bound`).
- Node and proxy ages are 16 bits, so a stale entry that the sweep did not reach for 65,536 ticks would read as live again. `top hist_age_wrap` shows the sweep removing such entries on a quiet design, and nothing bounds the node and proxy sweeps under load. For the history, a tick between two ops a few cycles apart cannot be placed from the ports, so the forget time of 1 in that window is tested only in the history bench (`history forget_flight`).
- Mutants m44 and m50 survive without a test or a proof. m44 (`crs_hash_table.v`, a walk mark kept on a rewrite) changes only the walk's timing, which the specification does not fix. m50 (`crs_history.v`, the tick count's reset value) is believed equivalent, because every use of the count is a difference of two stamps, but the relational proof has not been written. Mutant m37 (policer refill order) is killed only by a checker assertion on the design's own order, while the specification leaves the refill phase free.
- The supervision receiver's op queue cannot fill while ring inputs stay at line rate, by the argument in the microarchitecture notes. Two assertions check the 64- and 160-cycle waits that argument gives, and nothing proves it formally.
- The supervision round checks loosen under traffic. A round settles only after output A has been idle for 200 cycles, so under constant traffic the sequence tolerances keep widening, and `sup_walk_epoch` runs its rounds 64 ticks apart for that reason. A proxy that changes within 600 cycles and two ticks of a round may or may not be in it, because the model forgets an aged proxy a few hundred cycles after the design does. The tests `sup_proxy_relearn` and `sup_rx_busy` also passed on the design before the proxy walk and receiver fixes, so they may not reach those cases; the unit tests `lookup walk_relearn` and `supervision sender_registers` fail on the old design.
- The reference model decides queue admission exactly only at an output whose `tready` a test holds low, because it does not see frames leave. Elsewhere a near-full queue leaves the outcome open, and only the drop counters are checked against the missing frames. Its admission also assumes that a held output's head frame gives back at most two pages, which the specification does not state. `police_overlap` sends policed frames from all four inputs at once; about a quarter of its checks cannot be called within the specification's windows, and their outcome is taken from the outputs and only counted.
- Counter reads under traffic are bounded with the policer's windows (40 cycles after byte 23, 64 after the last byte), because the specification ties no other counter event to a port handshake. Reads of the output counters, `STASH_OVF`, `SUP_TX` and `SUP_RX` are checked only never to fall. The specification does not say when `RX_TRUNC` counts a frame over 1,536 bytes, or whether `RULE_BYTES` and the policer debit of a truncated frame take its full or its truncated length, and neither is tested. The counters' 480-cycle merge interval rests on the lookup issuing at most one op every other cycle and on the register read channel's pacing; both are asserted in simulation and not proved. A 32-bit wrap is driven in the counter bench for a byte counter only.
- The express bound is loose (about 1,400 to 3,000 cycles measured against 23,284), so the express latency tests catch only gross starvation or a dropped express frame. `express_priority` checks the host output only, and since the queued-by times of 48 and 96 cycles are upper bounds, an egress that queues frames late but within them is not caught.
- An output idles 7 to 20 cycles between frames while it chooses the next one after the last beat. A backlogged output whose sink takes bytes with no inter-frame gap loses about 5% of its rate, which is why `line_rate_all` drops more than before; a MAC's gap of about 64 cycles hides it. A dropped or kept frame right behind another waits for the page walker, and an output then stayed idle up to 83 cycles after a last beat (`egress priority` seed 2), past a MAC's gap. Minimum-size frames are not affected.
- The history stash test fills one fully colliding set in strict age order, so it does not tell apart the two readings of which entry a full stash overwrites, which the specification leaves open.
- A seed's stimulus depends on the design's timing. The input port model's `tlast` noise term is compiled by Verilator into a call of the test's `$urandom` generator on every idle cycle, even with noise off, and the output model's random `tready` draws from it every cycle. A design change can therefore move a random test onto another scenario, as the egress change did for `cls_random_police` seeds 1 and 2, which lost every policer drop; that test now keeps one empty policer in each round. Port models with generators of their own were written but not merged, because they change every random test's scenario and the whole suite has not been run with them.
- Pending-twin losses occur naturally only when twins arrive within a frame time of each other. In the 768-source ring test the ring geometry keeps twins far apart, so the rule is exercised by the directed tests.
- A stale node or proxy entry counts toward the 256 or 512 limit until the sweep removes it, at most one sweep pass later, as the specification states.
