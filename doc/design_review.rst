Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only the requirements and the
plan. They worked concrete cases through it and reported the faults they could show. A second
review of the plan added cases 12 to 17. Each row gives the failing case, its severity, the fix now
in the design, and the test or run that covers it. Test names are those of ``dv/tests/*.list``.
A status of "open" means the covering test does not pass yet, and the README and
``dv/tests/known_issues.list`` list it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 18 8

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - 1
     - Reset while ring A is inside a frame. After the init walk the parser took the rest of that
       frame as a new one and delivered a made-up frame with a good FCS.
     - data corruption
     - Each input discards up to and including the first ``tlast`` after ``tready`` rises and counts
       a truncation.
     - ``top reset_mid_traffic``, ``top reset_sources_active``
     - closed
   * - 2
     - The host stalls inside a 1,500-byte multicast frame. Held frames sat at the queue head, so A, B
       and the interlink stopped for as long as the host stalled.
     - hang
     - A frame that must be complete before it leaves joins its queue at its last word.
     - ``top host_stall``
     - closed
   * - 3
     - An eviction outside the bypass. A twin two cycles behind an op that evicted its source found
       neither the entry nor the evicted copy and was delivered twice.
     - data corruption
     - Stash and relocation writes are inside the bypass, and two misses never choose the same slot.
     - ``history two_keys``, ``history evict_twin`` and their ``_reloc`` forms, the bypass
       assertion in the history checker, ``make formal`` (bounded at depth 13, stash included)
     - closed
   * - 4
     - 768 sources in 256 four-way sets left about 82 sources without a way, and overwritten
       windows let late twins through.
     - data corruption
     - Skewed ways, an 8-entry stash and one-step relocation.
     - ``ring ring_768`` (stash high-water 8 of 8, no overwrite)
     - closed
   * - 5
     - 512 proxies in 128 sets. Live proxies were evicted, so their own frames came back unrecognized
       and were delivered to the interlink again.
     - data corruption
     - Proxy table of 4 x 256 slots. A live proxy is never evicted. An SA that cannot be learned is
       dropped and counted. Host frames must carry our own SA.
     - ``ring proxies_512``, ``top proxy_full``
     - closed
   * - 6
     - A relearned proxy restarted its counter at 0 and about 5,000 intact frames were discarded.
       Every counter restarted after reset with the same effect.
     - requirement missed
     - A new proxy's counter starts from our own counter. Frames we originate stay off the ring for
       the reboot interval.
     - ``top reboot_interval``, ``top proxy_seq_seed``, ``ring proxy_return``
     - closed
   * - 7
     - Three maximum frames admitted to one output in consecutive cycles all saw enough free pages,
       then ran the free list dry midway.
     - data corruption
     - Admission reserves one class maximum frame of pages and releases the rest at the last word.
     - ``top quota_three_max``, free-list and quota assertions in the queue checker
     - closed
   * - 8
     - An express quota sized in bytes, while admission needed whole pages, dropped 11 of 12
       conforming frames.
     - requirement missed
     - Quotas are in pages, with a maximum frame size per class.
     - ``top express_latency``, ``top express_latency_60``
     - closed
   * - 9
     - Supervision frames lacked the SupPath and SupVersion word, so receivers learned nothing.
     - requirement missed
     - The word is in the frame format, and the receive offsets follow it.
     - ``top sup_rounds``, ``top sup_rx``, ``supervision sender``, ``supervision receiver``, tshark
       check of every supervision frame
     - closed
   * - 10
     - With g at the line rate the burst term went negative and the bound fell below a correct
       design's measurement.
     - requirement missed
     - Per-flow g is the line rate less the other express flows' rho, the burst term is floored at
       zero and police_set refuses C at or below rho.
     - ``top express_latency``, ``top express_latency_60``, ``top cls_registers`` (refusal)
     - closed
   * - 11
     - Interlink to ring was conceded at store-and-forward although most types carry their length in
       the parse window.
     - requirement missed
     - Length predicted at the header for IPv4, IPv6, ARP, GOOSE, SV, PTP and 802.3.
     - ``top latency_inter_ring``
     - closed
   * - 12
     - A corrupted sequence number far ahead of the window slid it at the header. A bad FCS cleared
       only the pending bit, so up to 8,129 intact frames of that source fell behind the window.
     - data corruption
     - A sequence ahead of the window, or from a new source, is held only in the pending record, and
       the window slides at a good end.
     - ``history twin_pending``, ``ring seq_corrupt_ahead``
     - closed
   * - 13
     - An interlink IPv4 frame whose total length was corrupted to a smaller value was cut at the
       predicted length with ``tuser`` low, so receivers accepted a truncated frame.
     - data corruption
     - A frame longer than predicted ends with ``tuser`` set and is sent again whole once its end
       is good. A shorter one ends at its own last byte, padded to 60 bytes at most, and is
       marked.
     - ``top pred_mismatch``
     - closed
   * - 14
     - An interlink frame with a flipped SA bit was learned as a proxy under a ring node's MAC, and
       that node's frames were then removed from the ring as our own.
     - data corruption
     - A new proxy is provisional until its frame ends good, and is removed at a bad end. A
       provisional proxy does not remove a ring frame whose SA is a known ring node.
     - ``top proxy_bad_fcs``, ``ring proxy_fcs_leaves_none``
     - closed
   * - 15
     - A ring frame refused by a full interlink queue kept its deliver bit, so its intact twin was
       discarded later.
     - data corruption
     - Separate interlink and host bitmaps, and a refused direction is cleared at the frame's end.
     - ``top refused_twin``, ``history refused``
     - closed
   * - 16
     - Policers counted stream bytes while the wire carries 24 more per frame, so two conforming
       express flows of short frames overloaded an output.
     - requirement missed
     - Every policer quantity and the service rate are in egress wire bytes.
     - ``top express_latency_60``, ``top cls_policer``
     - closed
   * - 17
     - After a reset inside a host frame the next frame was appended to the fragment, and the host
       saw one frame with a good status.
     - data corruption
     - Every output sends one beat with ``tlast`` and ``tuser`` after reset, before any frame.
     - ``top reset_marker``, ``top reset_sources_active``
     - closed

The review also noted that a ring frame is forwarded at most once, so nodes on one side of this
block see a far sender's frames on one port only. That is kept as the requirements fix it, and the
specification says so.

Review of the RTL
-----------------

The RTL was then read by designers who had not written it, looking for faults they could show. The
findings below were fixed or settled in the specification. The unit reviews also confirmed many
cases (pointer wraps, free list and reservations, bypass merges, provisional proxies, X masking after
the init walk) without finding a fault.

.. list-table::
   :header-rows: 1
   :widths: 34 12 34 20

   * - Finding
     - Severity
     - Fix
     - Covered by
   * - Every input accepted a beat in the first cycle of a reset, because ``tready`` came from a
       flop that clears only at the end of that cycle.
     - requirement missed
     - ``tready`` is gated by ``rst_n``.
     - ``top reset_sources_active``, reset assertion in the ingress checker
   * - The history stash's choice of the oldest entry to relocate was a chain of eight
       compare-and-select steps, 0.61 ns past the 3.0 ns cycle at the slow corner before wires.
       The choice of the entry to overwrite had 18 ps left.
     - timing
     - All pairs are compared at once, and the relocation choice is registered first. The worst
       path of the lookup with the history is 1.72 ns before wires.
     - Yosys and OpenSTA run of ``crs_lookup``, the put-choice assertions in the history checker
   * - A commit that only cleared refused directions did not refresh the entry's age.
     - requirement missed
     - Every header test or commit that writes an entry refreshes its age.
     - ``history refused_age``
   * - Frames longer than their class maximum had no specified outcome.
     - specification gap
     - The specification states that the frame is ended with an error at its last reserved word.
     - ``top oversize_class``
   * - Stale entries still count toward the node and proxy limits until the sweep removes them.
     - specification gap
     - The specification states it, with the bound of one sweep pass.
     - ``top aging``
   * - The egress buffer word layout was written and read with separate literals.
     - style
     - One set of field macros in ``crs_defs.vh``.
     - every queue test
   * - Two mutants survived with no known cause, the ingress admission bookkeeping index (m28)
       and the macro address width of the 128-deep RAM tiles (m30). Either could have hidden a
       fault in admission results or in the node table's RAM mapping.
     - test gap
     - m28 survived because every earlier frame was long enough for its admission results to come
       back before ``tlast``, so a short refused frame now covers it. m30 only doubles the macros of
       a 128-deep RAM, which a miter proves equivalent.
     - ``top admission_short``, ``dv/mutants/equivalent.sh m30``
   * - The hash functions of the node, proxy and history tables were not specified, so no test
       could fill one set, and the stash, relocation and write-buffer paths of the node and proxy
       tables (m19 to m22) were not reached from the ports.
     - specification gap
     - The specification states the four hash functions (Table hashing). The model computes them,
       and tests fill one node set and one proxy set past the stash, hit entries in the stash,
       relocate out of it and learn one SA from A and B in back-to-back ops.
     - ``top node_set``, ``top proxy_set``, ``top learn_race``, ``top table_window``, ``lookup stash_full``
   * - The history victim choice with slots in flight (m23) had no test with two new sources racing
       into one full set, and the specification did not say which entry is the oldest while an
       earlier op is still writing one.
     - test gap
     - The specification states that an insert sees the entries and ages of every earlier op.
       History tests race two new keys into a full set and a full stash within the bypass window,
       and one refreshes the oldest way entry two cycles before a new key commits, which decides
       the entry a later stash overflow drops. That test kills m23.
     - ``history set_race``, ``history set_race_aged``, ``history set_race_touch``
   * - Reset values of three registers (m17, m25, m27) were unobserved.
     - test gap
     - The editor and ingress frame lengths are data written before every read, so their resets are
       gone and their rows left the table. The history record flag is control state, and a
       k-induction proof shows that its reset value cannot be seen.
     - ``dv/mutants/equivalent.sh m25``
   * - A full set evicting an active source mid-burst was tested only in the history bench.
     - test gap
     - A ring test sends five sources hashed to one history set, one mid-burst when the fifth
       arrives, with loss on the paths.
     - ``ring history_crowd``
   * - ``top line_rate_all`` oversubscribes three outputs, so a block slower than line rate could
       pass it.
     - test gap
     - Tests load every input and output with 60-byte frames at line rate with no output
       oversubscribed, with and without twins on the ring ports, and check zero drops and a busy
       fraction of 3 in 8 at each output.
     - ``top line_rate_pairs``, ``top line_rate_twins``
   * - ``crs_ram_sp`` had no reset, and its control flops relied on every user holding ``ce`` low
       in reset.
     - style
     - The wrapper takes ``rst_n`` for its control flops.
     - every test, ``dv/mutants/equivalent.sh m30``
   * - The synthesis report gave only a total of about 292,000 cells.
     - review gap
     - The README gives the cells of each unit. The egress queues held over half of the design in
       their flop page and frame links. Both links now sit in single-port RAMs and free pages in a
       bitmap, which took each queue from 37,997 to 10,099 cells. The full design, with the
       classifier, policers and supervision added since, is 379,548 cells with +1,145.8 ps of setup
       slack. The lookup engine is still out of proportion and is listed as a known issue.
     - ``make synth TOP=<unit>``, ``make synth``
   * - The link RAM change was reviewed on its own. The notes said a page link read never met a
       pending write because the reader waits for the next page's first word. A reader right behind
       its writer asks in the cycle the write is still pending, and is correct only because alloc
       writes win the port.
     - cosmetic
     - The notes give the real reason and warn that no request may take the port ahead of an alloc
       write. No other fault was found in link port sharing, walks, a full buffer with quotas
       summing to 256, express during a head-link fetch or reset in mid-operation.
     - the page link read and write assertions of the queue checker, every top test
   * - With express bursts to an output whose normal queue stayed backlogged, a frame joining the
       empty express queue wrote its link through the queue's stale tail page, which by then could
       be the first page of a queued normal frame. The normal queue then read an express frame
       twice and returned its pages twice.
     - data corruption
     - A joining frame is linked only behind a frame still queued, because an empty queue takes the
       new frame as its head.
     - ``top express_latency``, ``a_read_after_write`` in the queue checker
   * - The history stash chose its relocation candidate from an age order registered a cycle
       earlier, so in the cycle after a place was filled the new entry was ranked by the stamp of the
       invalid entry it replaced. That stamp is the unreset power-up value or the 0 that the init
       walk and the sweep write, so the relocation order depended on initial values. The
       equivalence proof of mutant m50, which starts the tick count one lower, found it.
     - requirement missed
     - A stash entry is offered only once the order was taken while it was valid, one cycle after
       its place is filled.
     - ``dv/mutants/equivalent.sh m50``, every history test
   * - Mutant m44, a write that keeps the previous walk's mark, survived ``lookup walk_marks`` and
       ``walk_race`` and was believed to change only the walk's timing. A proxy that a relocation
       swaps into the stash while one walk runs, and moves back after it ends, would then carry the
       old mark into the next walk, which has the same parity and leaves the proxy out of its
       supervision round.
     - test gap
     - The gold design clears the mark on every such write. Unit and top tests now swap a marked
       proxy through the stash and back and check every round, and checker assertions require
       every written mark to name the latest walk. The specification states that a refresh or a
       move between table slots does not excuse a proxy from a round.
     - ``lookup walk_swap``, ``top sup_walk_swap``, ``a_post_mark`` and ``a_stash_mark`` in the
       hashed table checker

Review of the counter RAM, walk marks, history ages, frame choice and clock gates
---------------------------------------------------------------------------------

The counter RAM, the proxy walk marks, exact history aging, the egress frame choice and the clock
gates were reviewed by a designer who had not written them. We worked each case below through the
RTL cycle by cycle and recomputed the bounds in the architecture notes. One statement of the notes
is contradicted by a measured case. No fault of the RTL could be shown.

.. list-table::
   :header-rows: 1
   :widths: 34 12 34 20

   * - Finding
     - Severity
     - Fix
     - Covered by
   * - The frame choice notes say the idle cycles between frames cost no line rate, because a MAC
       spends 64 cycles after every frame. With two long dropped frames queued back to back, the
       second waits in ``R_DROP`` for the walker, and the next good frame is offered 83 cycles after
       the last beat (``egress priority`` seed 2), 19 cycles after a MAC would take it.
     - documentation
     - Open. The notes must give the exception and its bound (one walk of up to 25 pages per
       dropped frame queued behind another), or a second walk must be taken without waiting.
       Minimum frames are not affected. Good 60-byte frames mixed with four times as many dropped
       60-byte frames, sent at a byte per cycle, are offered 8 to 20 cycles after the last beat,
       with dropped frames taken first in over half of the gaps.
     - ``egress priority`` (reports the idle range), ``egress drop_stream``
   * - Counter RAM, no fault found. Back-to-back counter reads reach the engine at least 5 cycles
       apart, because the next one arrives 4 cycles after the last at the earliest and then meets
       the merge cycle of the second sweep op. A word therefore waits at most 480 cycles between
       merges and 482 after its first-pass write, inside the 484 that sizes the 9-bit pending
       counts. Rule hits and byte updates come every other cycle at most (8 bits, and 242 x 4,095
       bytes in 20 bits). The stress bench reached 476 cycles, 476 events and 237 byte updates of
       4,095. Also worked: a read of a word the first pass has not written, a read in the cycle
       after a merge write, a read and an event in one cycle, reset in mid-sweep over the unreset
       RAM, and the 32-bit wrap.
     - none
     - None needed.
     - ``counters stress``, ``counters reset``, ``counters wrap``
   * - Proxy walk marks, no fault found. A proxy handed over in walk n, aged out and relearned
       into a row ahead, a row behind or the stash is handed over once. Also worked: an insert in
       the cycle a walk starts, marks of walk n in the write buffer at the start of walk n + 1,
       an op that reads an entry before the clear and writes after it, a confirmation after the
       next walk start, relocation into the row being read and during the stash step (both
       held off), a swap out of a row ahead, and dead entries that keep an old mark.
     - none
     - None needed. The walk's time was argued from the op rate and not proven.
     - ``lookup walk_marks``, ``lookup walk_relearn``, ``lookup proxy_walk``
   * - History ages, no fault found. Worked: the op time taken at stage 3 against the stage 2
       compare, bypassed entries that age one tick per stage in stages 5 to 7, a forget time of 1
       with a tick between two ops two cycles apart, the 17-bit stamps against the 61,440-cycle
       sweep pass, relocation giving way after 16 cycles, and the 16-bit age of a moved stash
       entry, which is exact because only fresh entries move.
     - none
     - None needed. The sweep bound with table reads is not checked, as the notes state.
     - ``history sweep_starve``, ``history forget_flight``, ``history random_reloc``
   * - Frame choice, no fault found. Worked: the FIFO credits return on the same edge that
       lowers ``s_ready``, so no choice falls before the last beat; the reset beat; a resend whose
       words wait in the FIFO; an express queue fetching its head link, which holds back normal
       frames; the walker's page counts for held and kept frames; walker and data pushes never in
       one cycle. We followed the derivation of the queued-by figures (22 and 45 cycles against 48
       and 96) and found no missing step.
     - none
     - None needed.
     - ``egress random``, ``egress priority``, ``egress drop_stream``
   * - Clock gates, no fault found. Every gated bank loads on exactly its gate enable, none has a
       reset, and the flops that qualify its contents (stash live and mark bits, walk hold, the
       provisional record, the supervision and table read stages) are reset and not gated. The
       latch model holds the enable through the high phase, and the m22 proofs read the cell with
       multiclock on. The classifier rule rows and policers were not reviewed, because their
       gates had not landed.
     - none
     - None needed.
     - every lookup and top test, ``dv/mutants/equivalent.sh m22``

Review of the classifier and policer clock gates and the port constraints
-------------------------------------------------------------------------

The clock gates of the classifier rule banks and the policer banks, the gated banks of the hashed
tables and the lookup tables, and the port constraints were reviewed by a designer who had written
none of them. We worked every gate enable through the RTL cycle by cycle against the loads its bank
must take, and recomputed the port budgets of ``syn/constraints.sdc``. No fault of the gated RTL
could be shown. The port budgets do not add up across a unit boundary, which matters because
``make pnr`` lays the design out one unit at a time. We then read the later changes to ``rtl/`` and
checked the newly specified counter, truncation and stash rules against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 34 12 34 20

   * - Finding
     - Severity
     - Fix
     - Covered by
   * - Policer banks (``crs_policer.v`` 192 to 234), no fault found. The level gate opens on
       exactly the three selects of the bank's AND-OR data (write, refill, debit), which exclude
       each other, and on reset, where all three are low and the bank clears. Worked: a debit in
       the refill read cycle (held off by ``debit_turn`` and carried), a debit in the refill write
       cycle (folded into ``fill_take``), a write in either cycle (refill cancelled, the write less
       a debit of the same cycle), a debit of another policer beside a refill, and reset with a
       refill in flight. The configuration gate opens on a write and on reset only. Reset leaves
       ``sigma``, ``rho``, ``C`` and both levels at 0, as a load of an unwritten policer must
       return. Every enable comes from rising-edge flops through decoders, and none depends on a
       level.
     - none
     - None needed.
     - ``classifier policer_merge``, ``classifier policer_random`` (every level against a
       cycle-level model in every cycle), the policer checker
   * - Classifier rule banks (``crs_classifier.v`` 67 to 103), no fault found. The value bank
       opens on the commit and the action bank one cycle later, both also in reset, where they
       clear to 0 as a load of an uncommitted rule must return. A lookup that matches in the
       commit's cycle reads the old value and then the old action. One that matches a cycle later
       reads both new, and back-to-back commits to one index stay paired. The readback select
       decodes a 5-bit index over 32 rows, so it is one-hot, as are the policers' turn, debit and
       readback selects. The priority pick is one-hot or zero, and zero takes the default action.
     - none
     - None needed.
     - ``classifier rules``, ``top cls_commit_traffic``, ``top cls_registers``, the rule row checker
   * - Hashed and lookup table banks, no fault found. A stash row (``crs_hash_table.v`` 657 to
       678) opens on an op write or a swap, which ``a_one_stash_write`` keeps apart. The swap
       enable depends on the stash rows' own data through ``stash_fresh`` and ``stash_age``, which
       is a path from a flop to a gate enable and not a loop. The walk hold (600 to 637) loads only
       while it is empty, so a MAC on offer never changes. The supervision stages, provisional
       record, table read stage and window (``crs_lookup_tables.v`` 142 to 170, 621 to 636 and
       684 to 766) each load on their own valid, and every use is qualified by a reset flop. The
       stash rows have no reset, and an unwritten stash slot still reads 0 in a table window
       because the window tests the live bit.
     - none
     - None needed.
     - ``lookup stash_full``, ``lookup walk_marks``, ``top table_windows``, ``top sup_rx``
   * - The hold checks of the gated banks sample on the falling edge (``crs_classifier_checker.sv``
       165 to 175 and 220 to 245). They are aligned: ``written_q`` is the enable of the last rising
       edge and the saved copy is one cycle older, so a bank that changes without its write fails,
       and the falling edge cannot hide such a change. They do not check the value written, which
       is left to the readback tests, and the policer level bank has no hold check at the top
       level. The stated cause is not confirmed. In a small Verilator 5.052 case, a rising-edge
       hold check with an explicit rising-edge copy passed on a gated bank, and the same check
       written with ``$past`` of a net taken from an unpacked-array port failed in every cycle
       after the first write, with or without the gate.
     - documentation
     - Open. The checker comments and the README's known issue should give the ``$past`` cause, or
       no cause. A level bank hold check (levels and pass flag unchanged while no select is high)
       would cover top-level runs.
     - the classifier unit bench compares every level in every cycle
   * - The port budgets overlap (``constraints.sdc`` 19 to 22). Maximum input and output delays add
       up to 1,800 ps against the 2,950 ps of a cycle less uncertainty. On a path that crosses a
       unit boundary with logic on both sides, the sending unit may use 2,100 ps less its clock
       insertion and the receiving unit 2,000 ps plus its own, so both layouts pass with the path
       up to 1,150 ps over the cycle. Examples: ingress op queue to ``op_valid``, the lookup
       arbiter, ``op_ready`` and back into the queue pointers, and ``rule_cmd_index_reg`` through
       the rule readback into the staging registers.
     - risk
     - Open. The input and output maxima must add up to at least 2,950 ps (for example 1,500 ps
       each), or the 900 ps budgets are kept only for ports that a flop drives or takes directly.
     - ``make synth`` of the full design times these paths whole, with ideal clocks and no wires.
       No routed run does.
   * - ``io_clk`` models every neighbour with one 50 ps source latency (``constraints.sdc`` 6 to
       11), while the routed trees are 57 ps deep in the editor and 290 to 440 ps in the egress
       queue. Against a neighbour on the same balanced tree, this makes input hold pessimistic by
       the unit's own insertion less 50 ps (the queue's 1,600 hold buffers), input setup
       optimistic by the same amount (up to 390 ps in the queue), and the output hold check empty
       once the unit's own insertion passes 100 ps. The comment names only the first effect.
     - risk
     - Open. Bracket the neighbours' insertion with ``set_clock_latency -source -early 50 -late``
       and the deepest tree, so that each check takes its pessimistic side, or set the latency to
       the unit's own insertion, and give the choice in the layout notes.
     - none
   * - The minimum delays do not meet (``constraints.sdc`` 20 and 22). A receiving unit assumes its
       inputs hold until 150 ps after the edge (latency 50 ps and minimum input delay 100 ps). A
       sending unit is only checked to hold its outputs until 100 ps (latency 50 ps and
       uncertainty 50 ps, minimum output delay 0). A sender that just meets its check changes 50
       ps before its neighbour's check assumed, so the hold uncertainty both sides reserved is
       gone at every unit boundary.
     - risk
     - Open. A minimum output delay of -100 ps, or a minimum input delay of 0.
     - none
   * - The false path from ``rst_n`` in ``syn/synth_timing.tcl`` (line 9) also removes the setup
       and hold checks from ``rst_n`` to the enables of the 151 clock gates, which take
       ``enable | !rst_n``. Those are clock gating checks against the gate's rising clock, not
       reset pins. Timed without the false path on the netlist of ``make synth TOP=crs_policer``,
       the worst of them has +1,574.7 ps of setup and +193.4 ps of hold slack, so nothing is
       hidden today.
     - documentation
     - Closed. The false path is removed, so every flop and every gate enable are timed from
       ``rst_n``.
     - none
   * - No gated clock tree has been built. An ICGx1 drives 257 flops per rule value bank, 69 per
       policer level bank, 60 per policer configuration bank and 164 or 83 per node or proxy stash
       row. ``make synth`` times the gate enables against an ideal clock, but after clock tree
       synthesis the gate's clock pin sits above its subtree, so each enable loses that subtree's
       insertion. On the netlists of ``make synth``, the worst enable of ``crs_policer`` has
       +1,496.4 ps of setup slack, but the node stash row enable of ``crs_lookup_tables`` has
       +377.6 ps (from the ``now`` input through the age compare and the move decision), within
       3 ps of that unit's worst path. The unit run gives ``now`` 900 ps of input delay, while in
       the block it leaves a flop.
     - risk
     - Open. Lay out ``crs_lookup_tables`` or, smaller, ``crs_policer`` and ``crs_classifier``
       (about 18,000 and 23,000 cells), and check the gated trees, skew and enable slack.
     - none
   * - The wrapper ties the cell's scan enable low (``crs_clock_gate.v`` 11). If scan is inserted
       later, no flop behind the 151 gates gets a shift clock.
     - risk
     - Open. A test enable input on ``crs_clock_gate`` once a scan plan exists. The requirements
       ask for none.
     - none
   * - Later RTL changes, no fault found. Two changes reached ``rtl/``, the comment on the node
       and proxy age check (``crs_lookup_tables.v`` 255 to 259) and the history stash's relocation
       offer (``crs_history_stash.v`` 113 to 139). An entry written into a place that was invalid
       is now offered only from the second cycle after the write, when the registered order ranks
       it by its own stamp. An entry rewritten while valid (an overwrite or an update in the stash)
       is still ranked for one cycle by the stamp it replaced, which is a tick count, and the
       specification leaves the relocation order free. The walk marks, counter timing, truncation
       and history stash victim changed the specification, tests and checkers only, so we checked
       the new rules against the RTL. A truncated frame's end op carries the
       1,536 bytes kept (``crs_ingress.v`` 329). An evicted entry takes the lowest free or stale
       stash slot, and with all eight live it overwrites the one with the most ticks since its
       last update, ties to the lower index (``crs_history_stash.v`` 100 to 111). A relocation
       displaces only the oldest candidate, and only when it is older than the entry it moves
       (``crs_history.v`` 513 to 519). A relocation swap drops the previous walk's mark
       (``crs_hash_table.v`` 464).
     - none
     - None needed. The new comment says the sweep must act before the age "wraps past the forget
       time". After the wrap the age is below the forget time, so "before its age wraps round,
       65,536 ticks after its last update" would be exact.
     - ``lookup walk_swap``, ``top sup_walk_swap``, ``history stash_victim``,
       ``history stash_victim_reloc``, the reference model's kept-length charge,
       ``dv/mutants/equivalent.sh m50``
   * - The specification now states that a stale node or proxy entry cannot read as live again with
       ``TICK`` at 1,024 cycles or more and forget times of 65,528 ticks or less
       (``interface.rst`` 1032 to 1040). That needs every node and proxy sweep pass to finish
       within 8 ticks, 8,192 cycles at the smallest ``TICK``. The text rests on a pass of "a few
       thousand cycles at line-rate load", which no test measures and no proof bounds.
       ``a_sweep_progress`` checks progress only after 32 cycles without lookups, walks, moves or
       held ops.
     - risk
     - Open. Measure the longest node and proxy sweep pass under line-rate load with supervision
       rounds and table reads, and report it beside the 8,192-cycle need, or give the condition as
       a limit of the specification.
     - none

Review of the complete block
----------------------------

The complete block was read once more as a design review, with ``bash .ci/run`` passing on it. The
RTL was complete, and the findings below were fixed in the RTL, the specification and the tests.
The next section is the review of those fixes.

.. list-table::
   :header-rows: 1
   :widths: 34 12 34 20

   * - Finding
     - Severity
     - Fix
     - Covered by
   * - Every row bit of the table hash was the parity of the MAC under a mask, so each way was
       linear over GF(2). Sources that differ in a few bit positions, as blocks of sequential
       addresses do, fell onto the image of a small subspace. ring_768's own population used 160
       of way 2's rows, and twelve blocks of 64 sequential MACs overwrote the history stash 56
       times in a placement model of the specification's rules. An overwrite under a high frame
       rate can let a twin through twice, and the node and proxy tables refused sources.
     - data corruption
     - Fixed. The rows come from a four-round mix of the MAC with a 4-bit S-box and a rotation
       diffusion, stated in "Table hashing" with two worked examples. The placement study and the
       reference model compute it from that text. Every named population now reaches 237 to 250 rows
       per way with no overwrite or refusal. About 2% of structured and random populations still
       overwrite the stash under the specification's relocation rule, as an ideal random hash
       does, and the README lists that.
     - ``make placement``, ``ring ring_768_grid``, ``ring ring_768_random``, ``top fill_*``
   * - The node and proxy sweeps had no guaranteed slot. Relocation moves, proxy walks and table
       reads could take every slot that lookups left, so the pass that keeps a stale entry from
       reading as live again after its 16-bit age wraps was measured (at most 1,110 cycles), not
       bounded.
     - risk
     - Fixed. Each sweep takes precedence over relocation and the walk once it has waited 16
       cycles. The specification states removal within 24,700 cycles (node) and 48,400 (proxy)
       after the forget time at any port load, and the forget-time rule that follows.
       ``a_sweep_bound`` asserts the row bound on every bench. The sweep's row pass also no longer
       skips a row after back-to-back reads.
     - ``lookup sweep_starve`` (fails on the RTL before the fix), ``top sweep_stale``,
       ``formal/sweep/crs_sweep.sby``
   * - The express tests measured at most 3,236 cycles against a bound of 23,284, so they could
       catch only gross starvation.
     - risk
     - Fixed. The bound now takes the express frame size from ``MAXF_EXP`` and a line-rate arrival
       line per input, and ``express_worst`` builds the bound's worst case at one output, within
       630 cycles of it. A planted wrong frame choice fails the test.
     - ``top express_worst``, deliberate test bug p01
   * - ``crs_history.v``, ``crs_csr.v``, ``crs_lookup_tables.v`` and ``crs_lookup.v`` were past
       the house limit of about 600 lines of logic.
     - style
     - Fixed. Each is split along its sub-blocks. Lookup stages 3 and 4 share one stage register
       module, the rule and policer staging share one command register module, and the node and
       proxy age checks share one module. ``crs_hash_table.v`` and ``crs_ingress.v`` stay whole at
       about 550 lines of logic.
     - the unit and top tests of each unit, and old against new side by side in random
       simulation for ``crs_history``, ``crs_csr`` and ``crs_lookup``

Review of the table hash, the sweep precedence and the issue grant
------------------------------------------------------------------

The S-box mix that replaced the parity rows, the precedence of the node and proxy sweeps over
relocation and the walk, and the arbiter that grants from the requests of the cycle before were
reviewed by a designer who had written none of them. We read ``crs_hash_mac.v``, the row hashes of
``crs_history.v`` and ``crs_hash_table.v``, the read select, sweep and wait counter of
``crs_hash_table.v``, ``crs_lookup_arb.v``, the request sides of ``crs_ingress.v``,
``crs_sup_rx.v`` and ``crs_csr.v``, and the new text in "Table hashing", "Registers" and the
architecture notes. We wrote the mix again in Python from the text of "Table hashing" alone, ran it
against the RTL in Icarus, placed the populations below with it, and recomputed the sweep and issue
bounds by hand. We timed the mix alone with Yosys, ABC and OpenSTA, ran ``make synth
TOP=crs_hash_table`` on the history branch, and ran two lookup unit tests on the history branch and
on main. We did not read ``crs_history_modify.v``, ``crs_history_ways.v``,
``crs_lookup_decision.v``, the formal harnesses or the new tests other than ``lookup
sweep_starve``, and we did not synthesize ``crs_lookup_tables`` or ``crs_history``.

.. list-table::
   :header-rows: 1
   :widths: 34 12 34 20

   * - Finding
     - Severity
     - Fix
     - Covered by
   * - The testbenches and the reference model still compute rows with the parity masks
       (``crs_table_hash_pkg.sv``, ``row_of`` and ``row_kernel`` in ``crs_lookup_tb.sv``), so
       with the mix in the RTL they look for entries in the wrong slots and build sets that no
       longer collide. ``lookup table_read`` expects proxy 02:00:00:10:00:01 in way 0 at row 0xCA,
       where the mix puts it at row 0xA5, and on the history branch it fails reading slot 202
       empty. ``lookup stash_full`` fails because its colliding proxies are learned instead of
       dropped. Both pass on main. ``ring history_crowd`` takes five sources from
       02:4E:5A:00:00:00 that share rows 0x5D, 0x74, 0xA6 and 0xCB under the masks but share no
       row under the mix (02:4E:5A:00:00:00 gives 0xA9, 0xB5, 0x9A, 0xCE and 02:4F:00:8E:DD:F4
       gives 0xAE, 0x87, 0xA2, 0x84). The five no longer fill one set, so the full set that evicts
       an active source mid-burst is no longer exercised (we did not run this test). The model's node and proxy refusals and its
       exact history placement are predicted for the old sets as well.
     - high
     - Fixed. ``crs_table_hash_pkg.sv`` computes the mix from "Table hashing" and builds
       colliding MACs by running it backwards. The lookup bench and ``lookup sweep_starve`` take
       their rows from it instead of their own parity copy or an instance of ``crs_hash_mac``, and
       ``ring history_crowd`` now checks that its five sources share all four rows. The coverage
       exclusion of ``crs_hash_mac.v`` is gone, because the mix now runs in simulation.
     - ``lookup table_read``, ``stash_full`` and the walk tests, ``ring history_crowd``, ``top
       irq_bits``, ``top sup_proxy_relearn``, ``top hist_age_wrap``, ``top counters_load``
   * - Table hash, no fault found. Both examples of "Table hashing" come out of the Python mix,
       and the RTL agrees with it on 203 MACs at 8 and 7 row bits. The S-box is a permutation,
       and the step with rotations 7 and 22 has full rank over GF(2) (13 and 29 give rank 46). We
       placed ring_768 (64 nodes and 704 proxies 02:60:00:00:NN:II), 768 and 1,024 sequential
       MACs, strides of 2 to 65,536, and grids of bytes and nibbles below bit 24. Every way
       reaches 236 to 253 of its 256 rows (random MACs 240 to 247), no two MACs share all four
       rows, pairs sharing two ways number 19 to 57 against 27 or 48 for random MACs, and every
       768-source set can be placed in the ways with no stash entry. For every single-bit
       difference and for additions of 1, 2, 3, 16, 256, 4,096, 65,536 and 2^24, over 2^20
       random bases, the chance of sharing a row is within 4% of 1/256 in each way and within
       sampling noise of 1/65,536 in each pair of ways, so taking all four ways from one
       permutation shows no correlation.
     - none
     - None needed. The text is enough to build the mix exactly.
     - none
   * - Hash timing, no fault found. Mapped alone onto the ASAP7 RVT cells at the slow corner,
       with no wires, a flop, the mix of one MAC for all four ways and a flop take 1,233 ps and
       about 1,500 cells. That agrees with the 1,300 cells and the 644.5 ps of stage 0 slack the
       notes give for the history. The notes give no figure for the node and proxy tables, where
       the mix sits between the lookup MAC and the address of every way RAM. On the history
       branch, ``make synth TOP=crs_hash_table`` (node table sizes) times ``lk_mac`` through the
       mix and the read and init selects to the fakeram address with 789.3 ps of setup slack from
       the 900 ps input delay. The unit's worst path, 306.3 ps, runs from ``stash_fresh`` to
       ``res_data`` and does not pass the mix.
     - none
     - None needed. The notes could give the node and proxy figure beside the history one.
     - none
   * - The removal bounds of 12,100 and 23,600 cycles take the host input as two ops per 60
       cycles. The host can send frames of 24 to 59 bytes back to back at a byte per cycle, and
       each raises a header op and an end op, because only a frame that ends before byte 24 is
       dropped without a decision. With two ops per 24 cycles, ``λ`` is 10/84 and ``1 - 6λ`` is
       2/7, and the notes' own formula gives 24,602 cycles for the node table and 48,346 for the
       proxy table. With ``TICK`` at 1,024 cycles, a proxy forget time of 65,489 to 65,512 ticks
       is then not covered.
     - documentation
     - Fixed. "Registers" states the bounds from two ops per 24 cycles, 24,700 and 48,400
       cycles, with forget times up to 65,488 ticks at a ``TICK`` of 1,024, and the top test takes
       them. ``lookup sweep_starve`` still paces the host at 60-byte frames, so the 24-cycle case
       is not measured.
     - ``top sweep_stale``
   * - The notes bound a row visit at four removals, because an entry written or moved during the
       visit stays fresh. A moved entry keeps its own stamp. A stash entry one tick short of its
       forget time can be moved by relocation into a slot of the row that the visit has just
       emptied, in the 16 cycles before the sweep is due, and expire at the next tick, so the next
       read of the row removes a fifth entry. The pass bound still holds, because a pass removes
       at most the entries live at its start and those learned during it, far fewer than four per
       row.
     - documentation
     - Open. The architecture notes name the fifth removal, but the count over a pass has not
       been derived again.
     - none
   * - Sweep precedence, no fault found. We recomputed 12,001 and 23,584 cycles from
       (53 n + 6 × 32) / (1 - 6λ) with λ = 8/224 + 2/60. Relocation and the walk are held off only
       while the sweep is due, and the wait counter restarts at every finished row, so both get the
       first 16 cycles after each row and neither starves. A walk whose hold buffer is full does
       not raise ``walk_want``, so it never keeps the sweep from its row. A table read that meets
       a removal returns the entry before or after it, because the read merges the write buffer
       and reads the stash flops in its result cycle, and "Table windows" and "Requests that
       meet" in the specification both say so. A proxy removed during a round is
       one the round may leave out.
     - none
     - None needed.
     - ``lookup sweep_starve``, ``a_sweep_bound``, ``formal/sweep/crs_sweep.sby``
   * - Issue grant, no fault found. Every requester keeps its op presented until its grant: the
       ingress op queue changes its head only on a pop, and an end op's ``eof_ready`` only rises
       (decided and no output due), the supervision queue is a FIFO, and ``tbl_req_valid`` falls
       only on its ready while a ``TBL_CMD`` write during busy is refused. Slots are never open in
       two cycles running, so the sample taken in the cycle of a grant, which still shows the
       granted op, is never used. ``rst_n`` clears the samples with the requesters, and no input
       has a reset of its own. An op raised in an open slot waits two cycles more than before and
       one raised in a closed slot none, so the two cycles added to the issue bounds (40 and 58
       cycles), to the check and debit times (42 and 66) and to the arbitration budget (8) cover
       it.
     - none
     - None needed.
     - ``lookup issue_phase``, ``a_header_issue``, ``a_eof_issue``, ``a_issue_wait``
   * - The comment on the supervision op queue (``crs_sup_rx.v`` 183 and 184) still gives issue
       waits of at most 64 cycles, where the architecture notes now give 66 and 134 for two.
     - documentation
     - Fixed. The comment gives 66 cycles.
     - none

Review of the frame cut, the host ingress rate and the reset timing
-------------------------------------------------------------------

A read of the block from its ports found three faults: a predicted frame past its class maximum was
padded to its prediction, back-to-back host frames made the host ingress fall behind, and the
synchronous reset was not timed into any flop. The mends were then reviewed by a designer who had
written none of them, who worked the cases below through the RTL and in directed runs.

.. list-table::
   :header-rows: 1
   :widths: 34 12 34 20

   * - Finding
     - Severity
     - Fix
     - Covered by
   * - With ``MAXF_NORM`` at 100, a correctly predicted 200-byte interlink frame left A and B as
       206 bytes: the 124 bytes its pages kept, the tag and 76 zeros, with ``tuser`` and a
       ``PRED_MISMATCH`` each. The queue ended the frame at its reserved pages with only the error
       flag, and the editor took it for a frame shorter than its prediction. With ``MAXF_EXP`` at
       60 an express frame of 1,500 bytes took 1,506 bytes of the output where ``M_i`` allows 90.
     - requirement missed
     - Fixed. The writer marks the word it ends such a frame with (``CRS_BW_CUT``), the reader
       passes the mark to the editor (``CRS_QW_CUT``), and the editor ends the frame there with
       ``tuser``, unpadded and with no mismatch. Egress editing states what such a frame holds.
     - ``egress cut_pages``, ``egress cut_pages_large``, ``egress cut_pages_host``,
       ``top maxf_cut_normal``, ``top maxf_cut_express``, ``top maxf_cut_past_prediction``,
       ``a_cut_when_past_pages``, ``a_marked_end_in_error``
   * - 300 host frames of 60 bytes back to back at a byte per cycle: the host ingress retired one
       frame every 62 cycles, its buffer filled, end ops waited up to 86 cycles after the last beat
       (bound 58) and header ops up to 63 after byte 23 (bound 40), and an ``RX_FRAMES`` read came
       out one short of its bound. Behind supervision frames, ``s_host_tready`` stayed low 74
       cycles before a host frame (bound 60). Every output read only the head frame, so the
       slots lost at each frame change were never made up.
     - requirement missed
     - Fixed. Each output walks the frame records with a record pointer of its own, and the host
       mux holds the host for the cycles that short last words owe, just after the first byte of
       its next frame and never between frames.
     - ``top host_full_rate``, ``top host_full_rate_odd``, ``top host_sup_wait``,
       ``top host_back_to_back``, ``top host_back_to_back_odd``, ``top sup_host_back_to_back``,
       ``a_eof_issue``, ``a_word_wait``, ``a_owed_bound``
   * - ``syn/constraints.sdc`` declared a false path from ``rst_n`` to every flop data pin. For a
       synchronous reset that is the whole reset path, so reset release was untimed into every
       flop while the readies that ``rst_n`` gates stayed timed. A late release at the AXI4-Lite
       address and data holding flops could lose the first write after reset.
     - requirement missed
     - Fixed. The exception is removed and ``rst_n`` is timed into every flop from its 1,000 ps
       budget at both corners.
     - ``make synth``, ``make pnr`` (the README gives the figures)
   * - A held frame past its class maximum joins its queue at the cut word, so ``DROP_HELD_ERR`` was
       counted while the frame was still entering (``MAXF_NORM`` 100, a 1,500-byte host frame, a
       read 700 cycles after byte 0 saw 1), which Counter timing did not allow.
     - documentation
     - Fixed in the specification. Counter timing takes the last byte the reserved pages keep as
       the earliest point for such a frame.
     - none
   * - A cut-through frame shorter than its prediction is padded to the prediction whatever the
       class maximum. An express 60-byte frame predicted at 1,500 with ``MAXF_EXP`` at 60 left as
       1,506 bytes, where ``M_i`` allows 90, so the bound of the other express flows at that output
       does not cover a frame whose length field claims more than its pages keep.
     - requirement missed
     - Fixed. The editor ends such a frame with its own last byte, or with the last byte of its
       padding to 60 bytes when it holds fewer, with ``tuser`` set and one ``PRED_MISMATCH``, and
       never pads toward the prediction. The frame of the case now leaves as 66 bytes. Egress
       editing states the new end, Work of one frame no longer carries the limit, and the README no
       longer lists it. The next section reviews the mend.
     - ``top express_short_pred``, ``egress short_pred``, ``top pred_short_all``,
       ``top pred_short_held``, ``top pred_short_maxf``, ``top pred_short_burst``,
       ``top pred_short_bound``, ``a_no_padding_past_frame``, ``a_short_ends_at_own_byte``
   * - The ingress notes derived the 73-cycle word wait by taking three owed cycles as the most that
       earlier frames add. Back-to-back frames behind a late decision keep the lag that decision
       cost, so at the asserted 40-cycle header wait a host first word can leave 50 to 53 cycles
       after byte 23, past ``a_first_word_wait`` (47), and for 24-byte frames the 40-, 47- and
       58-cycle bounds rest on each other.
     - documentation
     - The notes now give the case. It is open, listed in the README, and simulation has not
       reached it (longest header op wait 6 cycles in a loaded directed run of 24-byte host frames).
     - none
   * - No fault found in the per-output record and read pointers against the free pointer and the
       buffer wrap, the admission results without a record index (back three cycles after a first
       word, the next slot four cycles after it), empty records, runts and header drops, truncation
       and overrun, reset in mid-frame, record reuse, the owed-cycle count with the flush beat and
       the cap, and the supervision injection. In the egress, no fault found for pass, insert and
       remove edits in both classes at a maximum of one page, a frame that exactly fills its pages,
       a cut word at the prediction, the resend path and held frames.
     - none
     - None needed.
     - ``egress cut_pages``, ``top host_back_to_back``, ``top reset_mid_traffic``

Review of the padding of frames shorter than their prediction
-------------------------------------------------------------

The editor now ends a cut-through frame whose tail falls short of its prediction with the frame's
own last byte, or pads it to 60 bytes when it holds fewer, and marks that last beat with ``tuser``
and ``PRED_MISMATCH``. It no longer pads toward the prediction. The mend, its specification and its
tests were reviewed by a designer who had written none of them. We read all of
``crs_egress_editor.v`` before and after the change, the cut mark of ``crs_egress_queue_writer.v``
and the resend condition of ``crs_egress_queue_reader.v``, and in the specification Egress editing,
Egress queues, Policers and Express latency bound. We also read the README, the queue and editor
notes of the architecture notes, the output editing of the model, the new editor checker assertions
and mutant rows, and the tests ``egress short_pred``, ``top express_short_pred`` and the five
``top pred_short`` tests. We worked the cases below through the RTL by hand and searched the whole
repository for text of the old rule.

We ran ``egress short_pred`` (seeds 1 and 2), ``top express_short_pred`` and the five
``top pred_short`` tests (seed 1) on main with the new tests merged, and all of them passed. In
``top express_short_pred`` the 11 interlink frames that policer 0 passed left A as 66 bytes with
``tuser`` set, ``PRED_MISMATCH`` of A read 11, and the interlink and ring flows measured 81 and 82 cycles
against ``D_i`` of 7,505 and 7,339 cycles. In ``top pred_short_bound``, beside normal traffic, they
measured 490 and 3,885 cycles against the same bounds. On a copy with the editor before the mend,
``egress short_pred`` 1 and ``top express_short_pred`` 1 both stopped on the checker assertion
``a_short_ends_at_own_byte``. With the new editor checker assertions turned into cover points in
that copy, ``top express_short_pred`` failed on its own checks, with every interlink frame at A
1,506 bytes long and the ring flow at 14,059 cycles against 7,339. Mutants m59 and m60 were both
killed by ``egress short_pred`` 1. We did not run ``make synth``, ``make pnr``, ``make gates`` or
the rest of the suite, and took the layout and synthesis figures of the README as given.

.. list-table::
   :header-rows: 1
   :widths: 34 12 34 20

   * - Finding
     - Severity
     - Fix
     - Covered by
   * - No fault found in the mended editor. The two ring outputs share one path and differ only in
       LanId. The editor does not see the class, and the queue's cut mark alone tells it a frame
       that ended at its reserved pages. The tag goes in after SA, or after a VLAN tag, so it has
       left before any frame of 24 bytes or more ends. Frames of 24 to 59 bytes are padded to 60
       and leave as 66 bytes. A prediction of 60 is met by every frame of 60 bytes or less. A frame
       that ends exactly at its prediction keeps ``cut`` low on its last byte and ``ends_early``
       low. A frame of 59 bytes gets one pad byte. A frame ended by the queue carries the mark on
       its last word, which keeps ``ends_early`` low, and the writer's error sets ``tuser``. A
       prediction inside the kept bytes still cuts the frame first. Held frames, host frames among
       them, carry their stored length and never end early, and a resend copy is not checked. A
       short frame with a bad FCS gets ``tuser`` and one mismatch. With ``tready`` low in
       ``ST_PAD`` nothing moves until the output register is free, and the next frame's first word
       waits until the last beat is accepted. For pass and removal edits ``short`` is unchanged,
       and a frame passed from ring to ring keeps its length.
     - none
     - None needed.
     - ``egress short_pred`` (output always ready), ``top pred_short_all``,
       ``top pred_short_maxf``, ``top pred_short_burst`` (ring outputs at line rate or with a MAC's
       gap), ``top pred_short_held``, ``a_short_ends_at_own_byte``, ``a_user_when_due``,
       ``a_mismatch_when_due``
   * - No new timing path of concern. ``short`` now compares the byte count with the constant 60
       instead of a 12-bit length taken through the frame start multiplexer, and ``ends_early``
       reuses the equality compare of ``cut`` and ends at the ``tuser`` and mismatch flops of the
       output register. The 12-bit pad length register became one bit.
     - none
     - None needed.
     - ``make synth TOP=crs_egress_editor``, ``make pnr TOP=crs_egress_editor`` (figures in the
       README, not run in this review)
   * - ``M_i`` of Work of one frame now holds for every express frame. Let ``k`` be
       min(1,536, 64*q - 4), which is at least 60 because one page keeps 60 bytes. A passed frame
       leaves with at most ``k`` bytes, and a frame whose tag is removed with at most ``k`` less 6,
       padded to 60. A frame that gains a tag ends at the least of its own length, its prediction
       and ``k``, is padded to 60 at most and gains 6 bytes. No copy takes more wire bytes at its
       output than its policer charge ``w``. Only a frame sent again after a longer tail takes the
       output twice, and Bound doubles its terms for that.
     - none
     - None needed.
     - ``top express_short_pred``, ``top pred_short_bound``, ``a_no_padding_past_frame``
   * - No text of the old rule is left in the specification, the README, the architecture notes,
       the RTL or the model. What ``pad_len``, "padded to its prediction", "predicted length",
       "exception" and "M_i holds only" still find is the prediction itself, the queue cut or the
       new rule.
     - none
     - None needed.
     - none
   * - The README says that only documents and the egress unit bench changed after the last full
       CI run. The editor, the model and the specification changed after it, and the new tests,
       checker assertions and mutant rows m59 and m60 have had no CI run.
     - documentation
     - Fixed. The README gives the full CI run on the mended RTL and the one model line that
       changed after it.
     - ``bash .ci/run``
   * - No README figure gives the measured maximum of the new express latency cases beside their
       bound, which the requirements ask for.
     - documentation
     - Fixed. The README gives both tests' measured maxima beside their ``D_i``, from the CI run
       that followed the mend.
     - ``top express_short_pred``, ``top pred_short_bound``
   * - The test plan tells the history of the fault. It gives the lengths and latencies measured on
       the editor that padded toward the prediction, and says its cases tell "the old and the new
       rule" apart. A document should state what is true now.
     - documentation
     - Fixed. The test plan describes the cases by what they check, and the figures of the editor
       that padded toward the prediction are in the commit messages only.
     - none
   * - The plan review above still said that a frame shorter than its prediction is padded.
     - documentation
     - Fixed. Case 13 gives the present end of such a frame.
     - none
