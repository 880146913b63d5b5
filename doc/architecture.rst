Cornsilk-RedBox microarchitecture
=================================

The block is one synchronous design on a single 333 MHz clock. Each of the four frame ports has an
ingress (``crs_ingress``) that packs bytes into 32-bit words, parses the first 24 bytes and raises a
header op to the shared lookup engine (``crs_lookup``). The engine runs the fixed HSR rules, the rule
classifier and its policers, the node and proxy tables and the sequence history table in one fixed
pipeline and returns one decision per frame. The frame waits in a 64-word ingress buffer for its decision and then streams through a 4x4
crossbar (``crs_xbar``) on a fixed Latin-square calendar into the egress queue (``crs_egress_queue``)
of every output it goes to. Each queue feeds an egress editor (``crs_egress_editor``) that inserts or
removes the HSR tag and drives the output stream. The register slave (``crs_csr``) sits beside the
path and holds the configuration, the event counters and the interrupt logic.

::

   s_ring_a -> ingress 0 --+                                  +-> queue 0 -> editor 0 -> m_ring_a
   s_ring_b -> ingress 1 --+-- header / end-of-frame ops --+  +-> queue 1 -> editor 1 -> m_ring_b
   s_inter  -> ingress 2 --+                               |  +-> queue 2 -> editor 2 -> m_inter
   s_host -> mux -> ingress 3        crs_lookup            |  +-> queue 3 -> editor 3 -> m_host
   sup tx -+     |            history, node and proxy      |        ^
                 |            tables, fixed rules          |        |
                 +------ 32-bit words ------> crs_xbar ----+--------+
   s_axil <-> crs_csr (configuration, counters, irq)   sup rx A, B <- s_ring_a, s_ring_b

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - Ingress
     - ``crs_ingress``
     - packing, parse window, tag, path and size checks, length prediction, ingress buffer, launch
       into the crossbar, end-of-frame status
   * - Lookup engine
     - ``crs_lookup``, ``crs_lookup_arb``, ``crs_lookup_stage``, ``crs_lookup_decision``,
       ``crs_lookup_rules``
     - op arbitration, fixed pipeline, fixed rules, mode and reboot interval, sequence counters
   * - Classifier
     - ``crs_lookup_classifier``, ``crs_classifier``, ``crs_policer``
     - 32 ternary rules in flops, rule actions, committed and peak token buckets per rule, frame
       records and rule events
   * - Sequence history
     - ``crs_history``, ``crs_history_ways``, ``crs_history_modify``, ``crs_history_sweep``,
       ``crs_history_stash``
     - duplicate discard over three bitmaps, pending records
   * - Node and proxy tables
     - ``crs_lookup_tables``, ``crs_lookup_tables_age``, ``crs_lookup_tables_window``,
       ``crs_hash_table``, ``crs_hash_mac``
     - ring nodes and proxies, learning, proxy sequence counters, table window, stash, relocation,
       sweep
   * - Crossbar
     - ``crs_xbar``
     - Latin-square calendar, registered outputs
   * - Egress queue
     - ``crs_egress_queue``
     - paged 16 KiB buffer, admission, express and normal queues, cut-through and held frames
   * - Egress editor
     - ``crs_egress_editor``
     - tag insertion and removal, padding, error marking, prediction mismatch, reset marker
   * - Supervision
     - ``crs_sup_tx``, ``crs_host_mux``, ``crs_sup_rx``, ``crs_sup_rx_merge``
     - round timing, frame building, injection into the host input, reception into ops
   * - Registers
     - ``crs_csr``, ``crs_csr_axil``, ``crs_csr_regs``, ``crs_csr_staging``, ``crs_csr_command``,
       ``crs_csr_table``, ``crs_csr_counters``
     - AXI4-Lite slave, configuration, rule and policer staging, table window, counters, interrupts,
       tick
   * - Primitives
     - ``crs_ram_sp``, ``crs_fifo``
     - RAM wrapper over the ASAP7 fakeram macros, flop FIFO

Ops and decisions
-----------------

Each ingress presents one op at a time, in frame order: a header op when byte 23 is in, and an
end-of-frame op after ``tlast``. Two more requesters sit beside the ports: the supervision receiver
with one supervision op per good supervision frame, and the register slave with one table read per
``TBL_CMD`` write. The lookup engine issues at most one op every other cycle. Ring and interlink
header ops come first (round-robin among the three), then the host header op, then one round-robin
among the end-of-frame ops, the supervision op and the table read.

The arbiter (``crs_lookup_arb``) decides from the requests and op kinds it registered in the cycle
before, and never from the requests of the same cycle. No path therefore runs from a requester's
``valid`` to its ``ready``, which the unit-by-unit port budgets need. Every requester holds its op
until it is taken, and the cycle after a grant is never an issue slot, so a registered request is
still presented when it wins. An op raised in an issue slot is seen in the cycle after it and waits
for the next slot, which adds up to two cycles to every issue wait. A header op issued at cycle ``c``
hands its wanted directions to the history at ``c + 4``, gets the history result at ``c + 5`` and
returns its decision to the ingress at exactly ``c + 7``. Op and decision formats are in
``rtl/crs_defs.vh``.

The four ports raise at most eight ops per minimum frame time (224 cycles) between them. A table
read therefore waits for at most the slot it is raised in, the op in flight, the headers that arrive
meanwhile and one turn of the five other requesters at its own priority, about 27 cycles, which is
far inside the 200 cycles the register slave allows.

The end-of-frame op carries the frame's status and length, and the outputs that refused the frame
at admission (``CRS_OP_REFUSED``). Each egress queue answers every first word with an admission
result one cycle after the word arrives, and the ingress holds the end-of-frame op at the head of its
op queue until every output in the frame's mask has answered. The op queue has room for a frame's
header and end ops before the header goes in, so the wait never blocks a ring input.

Lookup pipeline
---------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - arbitration and issue, history request with SA and sequence
   * - 1
     - node and proxy reads on DA and SA, mode and reboot state sampled, rule match on the key
   * - 2
     - table data back, own-MAC and NetId compares, winning rule and its policer flag
   * - 3
     - hits and learning settled (proxy insert and counter, node refresh), write buffers updated
   * - 4
     - fixed rules, rule action, mode and reboot cuts, policer drop, directions handed to the history
   * - 5
     - history result, duplicate directions removed, frame record read by end-of-frame ops
   * - 6
     - decision, events and frame record registered, policer debit
   * - 7
     - decision at the ingress

``crs_lookup`` holds stages 0 to 3 and the tables, history and classifier. ``crs_lookup_decision``
holds stages 4 to 6 with the fixed rules (``crs_lookup_rules``). The frame fields that stages 3 and
4 only pass on are one register set (``crs_lookup_stage``), instantiated once for each stage.

Supervision ops and table reads go down the same stages without a decision. A supervision op reads
the node table on its TLV 23 MAC in stage 1 and writes in stage 3 like a ring end-of-frame op. It
sets the learned-from-supervision bit, the arrival port's seen bit and stamp, and the RedBox MAC and
its present bit, and leaves the frame counts alone. A supervision op that finds no slot, or finds
256 live nodes, is refused and counted like a refused data learn. The op is counted ``SUP_RX`` in
the cycle after issue.

A node or proxy table read addresses one way and row in stage 1 instead of the hashed rows, takes
the merged entry in stage 2 (RAM, write buffer and stash) and formats the ten ``TBL_DATA`` words in
stage 3 (``crs_lookup_tables_window``), so ``tbl_rsp_valid`` pulses four cycles after issue. A stash slot is read in the same
way, because the table shows a slot through the select of its lookup result, and the RAM read
then goes unused. The supervision op registers, the table window registers and the record of the
provisional proxy load only for their own ops, so each bank sits behind a clock gate. A history read is handed to the
history as a ``CRS_HOPK_NONE`` request with its read flag set, and its answer comes back five cycles
after issue. Only one read is in flight, because the register slave holds ``TBL_CMD.busy`` until the
answer.

The node and proxy tables share one core (``crs_hash_table``): four skewed ways, each a
``crs_ram_sp``, indexed by its own byte of the MAC mix (``crs_hash_mac``). Writes go into a
four-entry buffer that every lookup searches, and drain into the RAMs in cycles ops leave free, so a
learning write takes effect three cycles after issue whatever the RAM is doing. Ops that post writes
are held back while a buffer has fewer than two free entries. A provisional proxy is recorded per
interlink frame and confirmed or removed by that frame's end op.

An issue slot in which no op is granted still counts as an issue, so ops and these idle slots keep
one parity and the history sees at most one request every other cycle. Each idle slot goes to the
history as a ``CRS_HOPK_NONE`` request and to the node and proxy tables as a relocation slot. Both
tables have an 8-entry stash in flops that every lookup searches beside the ways. A stash entry
is written only by an op that puts an entry there and by a relocation swap, so the MAC and data of
each entry sit behind a clock gate of their own (``crs_clock_gate``) that opens only for those
writes, and the flops need no hold mux. The walk's hold of MACs is gated the same way. An insert takes a
free or stale candidate first (lowest way first), then a stash entry, and is refused only when both
are full. A relocation moves one stash entry per idle slot into a free or stale candidate, or swaps
it with the live entry of one candidate way, which then waits in the stash. That is one cuckoo step
and never a loop. A swap takes only an entry last seen longer ago than the one it moves, so ages
fall along a chain of swaps, and entries that share all their candidates settle instead of trading
places in every idle slot. The sweep reads a row only in a RAM cycle with no lookup and no relocation, and
posts a removal only when no op sits between its read and its write, so it never overwrites an
update in flight (see `Aging sweep`_). Relocation and the sweep start only while the write buffer holds at most one
entry, so they never take the room that learning ops wait for. A provisional proxy is never moved,
displaced or swept.

The node entry holds the MAC, the A and B frame counts and last-seen stamps, the ports-seen bits,
the learned-from-supervision bit and the RedBox MAC with its present bit. A data frame leaves the
last two fields as they are.

Proxy walk
----------

The supervision sender starts a walk with ``sup_walk_start`` once per round. The proxy table then
reads one row per free RAM cycle, in the same cycles the sweep would use, and takes that row's
entries that are live, fresh and confirmed into a hold of up to eight MACs. The hold hands them over
on ``sup_proxy_valid`` and ``sup_proxy_ready``, and the next row is read only when it is empty. The
stash is taken last, in one step, and ``sup_walk_done`` pulses once the hold is empty again. A start
while a walk runs is ignored.

While a walk runs, relocation writes only rows the walk has not reached, and none in the stash
step. A relocation into a row already passed, or a swap out of one into the stash, would hand an
entry over twice or not at all. Learning, confirmation, removal and the sweep go on as usual, so an
entry they change during the walk may or may not be handed over.

A proxy handed over early in a walk can age out, lose its slot to another MAC and be learned again
into a row the walk has not reached, or into the stash. To avoid handing it over twice, each proxy
entry carries a walk mark in the table RAM (a set bit and the parity of the walk during which the
entry was learned), and the walk leaves out entries marked with its own parity. The marks follow
these rules:

* An insert while a walk runs stores the mark set, with the walk's parity. An insert outside a walk
  stores it clear.
* Every other write (refresh, confirmation, relocation, a swap into the stash) keeps a set mark
  only while its parity is that of the latest walk, and stores it clear otherwise.
* A walk start clears the stash marks, through one valid bit per stash entry, and the mark held
  for the provisional proxy, so a confirmation after the next walk start stores it clear.
* Before the walk takes a row, it clears every set mark of the previous walk's parity in that row.
  It posts one clear per read through the write buffer, in the cycle after the read and only when
  no op posts in that cycle, and reads the row again until no such mark is left.

A one-bit parity aliases two walks later, so a mark must not outlive the walk after the one that
set it. A mark of walk n is written only while walk n is the latest walk. When walk n + 1 starts,
every such mark sits in a way entry, in the write buffer, or in an op between its read and its
write. Ops, relocation moves and relocation swaps drop it when they write, and the stash and the
provisional record lose it at the start.
Walk n + 1 reads every row, relocation writes only rows it has not reached, and a row is taken only
once it is clean, so no mark of walk n is left in a row behind the walk. Any later write into such
a row stores a mark of walk n + 1 or none. Hence no mark of walk n is left when walk n + 2 starts.

The clear is ordered after every write its read saw and before every later write, so it never
undoes an update, and an op that read the entry before the clear drops the old mark itself. A row
with marks costs one more read per mark, and marks occur only on entries learned during the
previous walk. The unit test ``walk_marks`` runs six walks with a proxy relearned into a way, one
relearned into the stash and one confirmed two walks after its insert, and checks that every walk
from the second on hands over each confirmed proxy exactly once. The unit test ``walk_swap`` has
relocation swap a proxy marked in walk n out of a way ahead of walk n + 1 and, after that walk, back
into a way, and checks that walk n + 2 hands it over. The top test ``sup_walk_swap`` builds the
same case from interlink frames and checks the supervision rounds. On every bench, the bound
checker ``crs_hash_table_checker`` asserts that no walk hands over a MAC twice, that every way write
carries no mark or one of the latest walk, and that no visible stash mark names an earlier walk.
The node table is never walked and has no marks.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``sup_walk_start``
     - in
     - one-cycle pulse, starts a walk unless one runs
   * - ``sup_proxy_valid``, ``sup_proxy_mac[47:0]``
     - out
     - a confirmed proxy, held until ``sup_proxy_ready``
   * - ``sup_proxy_ready``
     - in
     - the sender takes the MAC
   * - ``sup_walk_done``
     - out
     - one-cycle pulse after the last MAC of the walk

Aging sweep
-----------

Each table runs its own sweep in ``crs_hash_table``. The sweep reads one row in a RAM cycle that no
lookup, relocation read, buffer drain or walk read needs, and reads a row again only after the
result of its previous read. If the row holds a stale entry, the sweep posts the removal of the
lowest such way and reads the row again. The row is done when a read finds nothing stale. The stash
is checked one entry per cycle, in every cycle in which no op sits between its read and its write
and neither a relocation result nor a row removal takes the cycle. Staleness comes from
``crs_lookup_tables_age``, one instance per table, which applies the forget time to the candidate
and stash entries of every read.

Relocation and the walk could take every RAM cycle that lookups leave. So once the sweep has waited
16 cycles for its row it is due, and until the row is done relocation starts no move and the walk
reads no row. Table reads keep their issue slots. A table read uses the RAM in the first cycle after
its slot and leaves the second to the sweep, so it never keeps the sweep from reading. Holding table
reads back would tie their 200-cycle answer bound to the sweep, which lookups can hold off for as
long as they take every RAM cycle.

Once due, a row is done within 16 cycles, plus 5 cycles for each removal and 3 for each cycle in
which an op holds the sweep off. A frame op or supervision op holds both sweeps for two cycles
(stages 2 and 3). ``a_sweep_bound`` in ``crs_hash_table_checker`` asserts this on every bench under
any load, and ``make formal`` checks it on a small table (``formal/sweep/crs_sweep.sby``). The
removal bound of the specification follows from it.

* The inputs raise at most λ = 8/224 + 2/24 ops per cycle. Ring A and ring B raise three per
  224-cycle frame (header, end and supervision op), the interlink two, and the host input two per
  24 cycles, with frames of 24 bytes at one byte per cycle. At most 31 more ops can issue in any window: 16 from the ingress
  op queues, 5 from the supervision queues, and one per op kind and input for the phase.
* A row takes at most 16 cycles of waiting, one for its last result, 16 more, 5 for each of at most
  four removals, and 3 for each hold cycle, which is 53 cycles and the holds. With a forget time of at
  least 1,024 cycles an entry written or moved during a row's visit stays fresh for the visit (at
  most 419 cycles), so a visit removes at most the four entries it found. The one exception is a
  stash entry that relocation moves into a slot the visit has just emptied and that expires before
  the visit ends. It is a fifth removal in that row, and the count per pass rather than per row
  has not been derived again for it.
* n rows therefore take at most (53 n + 6 × 32) / (1 - 6 λ) cycles. After an entry expires, the
  sweep finishes its current row and reaches every row once more within rows + 1 visits, which is
  24,602 cycles for the node table (129 visits) and 48,346 cycles for the proxy table (257 visits).
  The specification states 24,700 and 48,400. With host frames of 60 bytes or more, as in
  ``lookup sweep_starve``, the same count gives 12,001 and 23,584 cycles.
* In that time each issue slot without an op gives the stash sweep a cycle unless a row removal
  takes it, so the stash is checked many times over.

The formal task bounds a due row of a 2-row table with the walk, an 8-entry stash and a wait of one
cycle, with ops, table reads and idle slots chosen freely in every issue slot, MACs drawn from four
values and ages below four ticks. It is bounded at depth 48, which is 24 clock cycles because the
stash clock gates take two solver steps per cycle. A copy of the table without the precedence also
passes at that depth, so the formal task covers the start of a due row, and whole rows are covered
by the assertion in simulation.

The unit test ``lookup sweep_starve`` holds one proxy in the stash behind four equally young
candidates, so relocation reads in every idle slot, runs walks back to back over a table whose
other proxies all age out at one tick, reads table slots without pause, and sends frames on all four
inputs at the rates above with host frames of 60 bytes. All 16 watched proxies must be removed within
23,600 cycles of their expiry. On seeds 1 and 2 the last was removed after 5,618 and 5,672 cycles. On the RTL before the
precedence, seeds 1 to 3 saw only 7, 5 and 7 of the 16 removed within the bound.

Classifier and policers
-----------------------

The classifier (``crs_classifier``) holds 32 rules of value, mask and action in flops. The key is
built from the stage 1 op (DA, SA bits 39 to 0, payload EtherType, TCI, port and the six flags) in
the layout of ``CRS_KEY_*``. We split the match over two stages so that each fits the clock:

* Stage 1 compares the key with all 32 rules (XOR, mask, 128-input reduce) and registers the match
  vector.
* Stage 2 picks the lowest set bit, selects its action and the pass flag of its policer, and
  registers them. With no bit set it takes ``DEFAULT_ACTION`` with ``police`` forced off.
* Stage 3 uses the action for the proxy sequence counter, which advances only when the action can
  leave an output on A or B.
* Stage 4 applies the action in ``crs_lookup_rules``, which is where the fixed outputs are known.

A commit writes value, mask and the valid bit in its own cycle and the rest of the action one cycle
later. Because a lookup matches in stage 1 and reads the action in stage 2, both always come from
the same version of a rule. A rule keeps only the action fields from bit 4 up, because the staging
registers always clear bits 3:1.

Rule storage is most of the unit, so we keep it lean:

* Each rule has two banks, one of value, mask and valid and one of the action fields, and each
  bank loads through its own ``crs_clock_gate``. Its flops then need no enable multiplexer, which
  on ASAP7 costs a mux and a reset gate per flop because the library has no enable flop.
* The gate enable is the bank's write select OR ``!rst_n``, so the bank sees the clock edges of a
  reset and clears. The reset data (zero) is common to all banks, so synthesis builds it once.
* The readback of a rule is an AND-OR over the decoded ``rd_index``, which maps to far fewer cells
  than a multiplexer tree. It is registered, so no path runs from an input of the unit to an
  output, and the staging registers take it two cycles after the index moved.

We kept the value and mask encoding for the compare. Storing "accepts 0" and "accepts 1" bits per
key bit would make each bit's test one gate, but a value bit under a zero mask would then load back
as 0, and a load must return the rule as it was committed.

``crs_lookup_rules`` applies the egress mask and host copy to the fixed outputs, then the mode and
the reboot interval. The reason for a drop is the first of mode, source check, own frame, local
traffic, drop action, policer and reboot, and stage 6 adds behind and duplicate for tagged ring
frames. Only a frame that still has an output after the mode is checked against its policer. A
frame that is dropped, or whose rule has skip duplicate discard, hands the history no directions,
so it leaves no trace there.

The stages, frame records and rule events sit in ``crs_lookup_classifier``, which holds the rule
table and the policers as submodules. Each input has a frame record (rule index, bytes counted,
policer debit owed, gains a tag), written at stage 6 of the header op from the final mask. The
end-of-frame op reads it at stage 5 and clears it. An input issues its end op at least two cycles after its header op, so stage 5 of the
end op is never earlier than the cycle after the record is written. At stage 6 the end op emits
the byte event and hands the policer ``w = max(L, 60) + 24``, plus 6 when the frame gains a tag.

The policers (``crs_policer``) keep each level in two's complement with 16 fraction bits. The
committed level has 38 bits, because it may pass ``sigma`` by one refill before the cap, and the
peak level has 30. A frame passes only on a positive level and an input holds at most one frame that is
not yet debited, so a level never falls below ``-4 * 1,566`` bytes. The bound checker asserts both
limits.

* Refill. A turn counter steps every cycle from reset. In cycle ``t`` the policer ``t mod 32`` is
  read and gains 32 times its rate, which is its rate shifted left by five bits. The sum is capped
  and written at ``t + 1``. No multiplier or divider is on the lookup path.
* Merge. A debit of that policer in the read cycle rides with the sum, and one in the write cycle
  is added to it. The write cycle subtracts the debit from the sum and from the depth in parallel and
  picks by the cap compare, so the cap applies before the debit.
* Other debits. A debit of any other policer goes through a second subtractor in the same cycle.
* Write. A policer write sets both buckets full, less a debit of the same cycle, and a write in a
  read cycle cancels the pending refill.
* Check. Each policer keeps a pass flag (both levels above zero) in a flop beside its levels. The
  flag is worked out once for each of the three sources of a level (write, refill, debit) and
  written with it, so the header check in stage 2 is a 32-way select. A check can miss a refill
  that lands in the same cycle, which only delays a pass by one cycle.

Each policer has two banks, each behind its own ``crs_clock_gate``:

* The configuration bank (``sigma``, ``rho``, ``C``) loads on a policer write only.
* The level bank (both levels and the pass flag) loads on a write, its refill or a debit. Its data
  is an AND-OR of the three sources with one-hot selects, in that priority. The selects are low in
  reset and the gate is open, so the bank clears on the reset edges.

Three reads cross the 32 policers, each an AND-OR over a decoded index: the refill read of the turn
(all five fields), the debit read (both levels) and the register readback (all five). The readback
is registered like the rule readback, and it keeps only the whole-byte bits of the levels. The
readback could ride on the refill read if a load waited for its policer's turn, but the
specification answers a load four cycles after acceptance, so it keeps its own read.

In any window of ``t`` cycles a policer receives at most ``t/32 + 1`` refills, at most
``rho * (t + 32)`` bytes. Frames pass only while the level is positive, and at most one frame per
input is passed but not yet debited. The bytes passed in the window are therefore below
``sigma + rho * (t + 32) + n * 1,566``, and the same holds for the peak bucket with ``P`` and ``C``.
That is the arrival curve the specification gives for the express latency bound.

The two modules synthesize as follows with ``make synth TOP=<module> RTL_LIST=rtl/crs_redbox.f``
(ASAP7, slow corner, 3.0 ns clock). No path runs from an input port to an output port. The worst
path of the classifier runs from ``key`` into the match vector, and that of the policers from
``debit_index`` through the debit subtractor into a pass flag. Both start at an input port and
carry the input delay of the SDC.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Flops
     - Clock gates
     - Worst setup slack
   * - ``crs_classifier``
     - 23,152
     - 8,844
     - 64
     - 1,589.0 ps
   * - ``crs_policer``
     - 17,783
     - 4,335
     - 64
     - 988.3 ps

In the classifier, the compare (4,096 XOR gates and the mask and reduce behind them) and the
readback AND-OR are most of the logic beside the rule flops. In the policers, the three AND-OR
reads and the level banks' source AND-OR are most of it, and about 3,600 buffers drive the
decoded selects and the shared write data across the 32 banks.

History pipeline
----------------

The history table (``crs_history``) runs a fixed 8-stage read-modify-write pipeline.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - four row hashes registered
   * - 1
     - all four ways read
   * - 2
     - read data back, per way MAC compare and age
   * - 3
     - bypass merge from stages 5 to 7, victim choice, stash search, pending-record compares
   * - 4
     - wanted directions in, window arithmetic, new entry, records, stash and twin flags updated
   * - 5
     - response and events, RAM write unless a read holds the port
   * - 6
     - deferred RAM write
   * - 7
     - bypass source only

Each candidate slot seen in stage 3 takes the youngest entry written by the ops in stages 5 to 7 for
the same way and row, so an op sees every write whose RAM cycle lands after its own read. A table
read uses the same path. It reads one row in every way in stage 1, picks its way from the merged
candidates (or its stash entry) in stage 3 and registers the entry, so it sees the slot between two
ops and never inside one. It writes nothing, and it never relocates. The stash
and the pending records change only at the end of stage 4, and no op is ever in stage 4 while
another is in stage 3, so they need no bypass. A write that would meet a later op's read is
deferred one cycle, and that cycle is always free because ops are at least two cycles apart.

The table is split into four modules. ``crs_history`` keeps the tick count, the init walk, the row
hashes, the request stages and the slot read, and holds the stash (``crs_history_stash``).
``crs_history_ways`` holds the way RAMs and their port, the stage 2 compares, the stage 3 bypass and
slot choice, and the writes in stages 5 to 7. ``crs_history_modify`` makes the stage 4 update, keeps
the pending records and registers the response and events, and ``crs_history_sweep`` runs the aging
sweep.

Row hashes
~~~~~~~~~~

Stage 0 computes the four rows from the request MAC, or from the MAC of the stash entry that a
relocation moves, and registers them. The node and proxy tables use the same ``crs_hash_mac``
between their lookup MAC and the RAM address. Each instance computes the whole mix of the
specification and keeps its own byte of it, and synthesis shares the rounds between the four
instances that see the same MAC. In ``make synth TOP=crs_history`` the hash adds about 1,300 cells,
and the stage 0 path from ``req_kind`` through the relocation select and the mix into the row
registers is the worst path of the unit, with 644.5 ps of setup slack at the slow corner. In the
node and proxy tables the mix sits between the lookup MAC select and the RAM address, and
``make synth TOP=crs_lookup_tables`` gives that path (``lk1_header`` to a node way's
``addr_in``) 443.4 ps of setup slack.

We replaced the parity rows because each of them was a linear function of the MAC. Sources that
differ only in a few bit positions, such as a vendor's block of sequential addresses, then land on
the image of a small subspace, and a way whose row functions lose rank on it reaches only half of
its rows or fewer. The ring test's own 768 sources did this to one way. The mix puts four rounds of
4-bit S-boxes between the MAC and the rows, so the rows of such a population spread like those of
random sources. We chose one permutation whose bytes give the ways, rather than a separate mix per
way, for two reasons. It costs one mix instead of four, and a testbench can build any number of MACs
that share all four rows by running it backwards, as it could with the kernel of the parity masks.

Ages
~~~~

An op takes its time in stage 3. A request in cycle ``c`` therefore counts every ``tick`` up to and
including cycle ``c + 2``. Stage 2 compares the RAM ages against the count that stage 3 will see,
the stash is searched in stage 3 itself, and stage 4 stamps the entries it writes with the op's
time. Each write in stages 5 to 7 carries the age of its entry against the current count and adds
every tick as it moves on, so a bypassed entry is aged and ranked exactly like one read from the
RAM. With a forget time of 1 an entry written two cycles earlier is already gone for the next op if
a tick falls between their two times.

Stamps in the entries are 17 bits, one more than the 16-bit time registers. An entry past its
forget time (at most 65,535 ticks) would read as live again only after 131,072 ticks, so the sweep
has at least 65,537 ticks to remove it. That is 65,537 cycles at the smallest ``TICK``.

The aging sweep reads and writes only in RAM cycles no op uses. Relocations could take every idle
slot while the stash holds an entry that finds no place and a tick comes every cycle, so once the
sweep has waited 16 cycles for its current row, relocation gives way until the row is done. Only
header and end-of-frame ops and table reads can then delay the row, and it is done within 12
cycles of the last of them (``a_sweep_bound`` in the history checker). Both ring ports at line
rate raise at most four history ops in 224 cycles, so without table reads a row takes at most 240
cycles and a pass of 256 rows at most 61,440 cycles. A table read needs a register write and a
busy poll of its own, which leaves the same gaps in practice, but that is not checked. Lookups still
apply the forget time themselves, so an entry the sweep has not reached yet never acts as live.

The stash rows load through an enable multiplexer on each flop. With a ``crs_clock_gate`` per row
instead, ``make synth TOP=crs_history_stash`` gives 7,504 cells (1,276 um2) against 12,313 cells
(1,719 um2), and ``make synth TOP=crs_history`` 43,646 cells against 48,510. The proof then needs
sby's ``multiclock on``, which takes two solver steps per clock, and its bounded check did not reach
13 cycles within the 420-second time-out, so the rows stay ungated.

The ways, rows, stash entries and window width are parameters (``WAYS``, ``ROWS``, ``STASH``,
``MAP_LOG``). The product uses 4 ways of 256 rows, 8 stash entries and a window of 64, and the
formal proof uses 2 ways of 2 rows, 2 stash entries and a window of 2. With two ways the oldest
slot is one compare instead of two levels.

Egress queue
------------

Each queue (``crs_egress_queue``) has one 4,096 x 39 buffer of 256 pages of 16 words, one write
context per input, and a reader. Admission reserves one class maximum frame of pages on the first
word and releases the rest at the last word. The descriptor is word 0 of the frame and is written
once, at the frame's end, in a cycle with no crossbar word. While the frame is still being written
the reader takes the descriptor from the writer's context. Reads use any cycle with no crossbar word
or pending descriptor write, one read outstanding at a time, into a four-word FIFO ahead of the
editor. A cut-through interlink frame whose tail turns out longer than its prediction keeps its
pages after the first pass and is sent again at once, complete, with ``CRS_QW_RESEND`` set.

The editor compares every frame that gains a tag, other than a resend, with the length in its
descriptor, which is the prediction for a cut-through frame and the stored length for a held one. A
longer frame is cut at that length with ``tuser`` set and the ``PRED_MISMATCH`` event, and its
complete copy follows as above when its end arrives good. A shorter frame ends as the
specification's Egress editing gives it, at its own last byte or padded to 60 bytes. We never pad it
toward the prediction, because the queue keeps only one class maximum of pages for the frame and the
express bound counts no more than that at the output.

A frame longer than its class maximum is ended with an error on the last word of its reserved
pages. The writer marks that word (``CRS_BW_CUT`` in the buffer, ``CRS_QW_CUT`` toward the editor),
because the editor could not otherwise tell such a frame from one whose tail fell short of its
prediction. The editor ends a marked frame where the queue ended it, with ``tuser`` set and no
``PRED_MISMATCH``, whatever its edit and class. It is padded only at the interlink and host outputs,
to 60 bytes after a tag is removed. A prediction that ends inside the kept bytes still cuts the
frame there as a mismatch. The error keeps a marked frame from being sent again, and a marked held
frame is dropped like any held frame with an error.

Free pages are a 256-bit map beside a free head register. An admission or an alloc takes the free
head, and in the same cycle the lowest page in the map replaces it, found by a search over 16 groups
of 16 bits. A returned page sets its bit, or becomes the head when no other page is free. The reader
returns one page at a time, so returns never write a link.

The pages of a frame and the frames of each class are chained through two link RAMs of 256 x 8
bits, each a single-port ``crs_ram_sp`` on one fakeram7_256x32 macro with 24 bits unused.

* Page links. An alloc links the frame's previous page to its new page, and the write goes to the
  RAM in the next cycle, ahead of any read. The reader fetches the link of its current page once the
  word that starts the next page is stored. The link write may still be pending in that cycle, and
  it is read correctly only because alloc writes have priority on the port, so no other request
  may ever be given priority over them. The data read that starts a page waits for that fetch,
  which costs the reader two cycles per page, or three to five when it runs close behind its writer
  or alloc writes hold the port, against a read rate of about 2.7 times the line rate.
* Walks. A held frame dropped for its error, and a frame kept for a resend once it has left whole,
  hand their pages back by walking the chain. The reader hands the first page and the page count
  to a walker and goes on with the next frame. The walker gives way to the reads on the link port
  and on the page return, and keeps a link it could not use at once. Each link is fetched in the
  cycle the previous one returns, so a walk frees one page per cycle while the ports are free. A
  second walk waits in ``R_DROP`` until the first one ends, which needs a dropped or kept frame to
  follow another within one walk, at most 25 pages.
* Frame links. Each class queue keeps its head, its tail and the link of its head frame in
  registers. A frame joining behind the head alone goes into the link register, and only a frame
  joining further back is written to the RAM, in the next cycle. A dequeue takes the new head from
  the link register and fetches the new head's link, when it has one, in the first cycle without a
  RAM write. Joins come at most three cycles in four, so the fetch waits no more than three cycles.
  Until it returns the reader starts no frame of that class, and while the express queue waits no
  normal frame either, which keeps the strict priority.

Frame choice
~~~~~~~~~~~~

The reader chooses the next frame only once the frame ahead has left the output. The strict
priority then holds at the wire and not only at the queue.

* The editor lowers ``s_ready`` from the cycle after it takes a frame's last word until the cycle
  after that frame's last beat is accepted. It starts with ``s_ready`` low after reset and raises
  it once the reset beat is accepted.
* The reader dequeues a head frame only in ``R_IDLE``, with every FIFO credit back and ``s_ready``
  high. With the FIFO empty, ``s_ready`` low can only mean that the editor still holds a frame's
  tail. The choice falls one cycle after the last beat at the earliest.
* A resend follows its cut copy from the same reader state, with no choice between them. Its words
  wait in the FIFO until the cut copy has left.

Between two frames the output then idles for the descriptor read, the first data read and the
editor. The egress unit testbench (``crs_egress_tb``, run by ``make test``) sees 7 to 20 idle
cycles from a last beat to the next first beat when a frame is waiting, and up to 39 in its priority
tests, where a second dropped frame waits for the walker. These cycles cost no line rate. A MAC spends 64 cycles on
preamble, FCS and gap after every frame, and even an output with no gap has 64 spare cycles in the
224 of a 60-byte frame at line rate. The express bound covers them as well, because the 1,566 bytes
of one normal frame in ``theta_out`` include that overhead.

A frame cut at a prediction shorter than its tail holds the output until the rest of its kept
words has been taken from the queue, at the pace of its input. In the ring output tests of the
egress testbench (``cut_pages_large``) the gap after such a frame reaches 1,840 cycles (seed 1).

The specification gives a frame 50 cycles from its byte 23 to be queued when it cuts through, and
96 cycles from its last byte when it is held. The pipeline stays inside both:

* Cut-through. The header op is raised 2 cycles after byte 23. With no end op of its own port
  ahead of it, it waits at most 10 cycles for its turn (the slot it is raised in, the op in flight
  and three header ops ahead of a host op), and its decision reaches the ingress 7 cycles after
  issue. The first word then waits at most 3 cycles for its slot and passes the ingress and
  crossbar registers, and the frame joins in the cycle the word arrives, 24 cycles after byte 23.
  A header op behind an end op of its own port issues within 40 cycles of byte 23
  (``a_header_issue``), and the frame then joins within 50.
* Held. A word leaves at most 73 cycles after the later of its write and its frame's byte 23 (see
  `Ingress buffer`_), so the last word of a frame leaves at most 73 cycles after the last byte and
  joins 5 cycles later, 78 cycles after it. At line rate the input is the slower side and the lag
  is a few cycles.

Ingress buffer
--------------

Each ingress packs its bytes into a 64-word buffer of 36-bit words (data, last, byte count and
error) and keeps up to eight frame records, one for each frame whose header op went in. A record
holds the frame's end in the buffer, its decision and the outputs that have not yet answered its
first word. Every output has a record pointer and a read pointer of its own and walks the records in
order.

* An output in a frame's mask sends a word in each of its calendar slots while one is written, and
  moves to the next record with the last word, so no slot is lost at a frame change.
* An output outside the mask follows the writer through the frame and steps past the record once
  the frame has ended. An output in the mask steps past a record that stored no word, and stops
  being due there.
* A word is freed once every read pointer has passed it. A record is retired once every output has
  passed it and its end op has issued.
* An admission result carries no record index. It belongs to the last frame whose first word went
  to that output, because the result is back three cycles after the word and the next slot of that
  output is four cycles after it.

An output takes one word every four cycles, exactly the word rate of a host that sends a byte per
cycle in frames of whole words. A frame of 4k + 1 to 4k + 3 bytes still fills a whole last word, so
back-to-back frames of such lengths would bring words faster than the outputs take them, and the
lag would grow until the buffer is full. The host mux therefore counts the missing bytes of every
frame into ingress 3 as owed cycles, repays one in each cycle without a beat, and holds the host for
what is owed just after the first byte of its next frame (see `Supervision and host port`_). At most
three cycles are owed at any time (``a_owed_bound`` in ``crs_host_mux_checker``). The ring and
interlink inputs run at line rate and leave far more idle cycles than they could owe.

The word wait follows from these rules. A decision comes at most 47 cycles after byte 23, because a
header op issues within 40 cycles (see `Counter timing`_) and decides 7 cycles later. It finds at
most the six words of bytes 0 to 23 waiting. The first of them waits up to 3 cycles for its slot and
the sixth leaves 20 cycles after it. For a frame alone, or behind frames whose decisions came
early, that gives 40 + 7 + 3 + 20 + 3 = 73 cycles from the later of a word's write and its frame's
byte 23, which ``a_word_wait`` in ``crs_ingress_checker`` asserts on every input.

That derivation does not cover back-to-back frames behind a late decision. Each output takes exactly
one word every four cycles, the host's rate, so the lag that an output gains while it waits for one
frame's decision stays with it through the frames that follow back to back. With 60-byte host frames
whose first header op waits H cycles, the next frame's first word cannot leave before its own byte
23 plus H + 10, whatever its own decision, so at H = 40 a first word can leave 50 cycles after byte
23 (53 with owed cycles), past the 47 of ``a_first_word_wait``. For 24-byte frames the same lag also
delays the end op, which waits for the admission results, and so the next header op, so the 40-,
47- and 58-cycle bounds rest on each other and have no closed derivation. Simulation has not
reached the case. The 40-cycle header bound is asserted in simulation and not proved, and so is
the word wait. In
``top host_back_to_back``, ``top host_back_to_back_odd`` (seeds 1 and 2) and
``top sup_host_back_to_back`` the host input's longest word wait was 35 cycles, its longest header
op wait 3 cycles and its longest end op wait 15 cycles. Across ``top line_rate_all``,
``top counters_storm`` and ``top random`` (seed 1 each) the longest word wait on any input was 46
cycles.
``a_first_word_wait`` asserts that a first word leaves within 47 cycles of byte 23, so that the
egress answers within 50. The same checker asserts that the read pointers stay between the free
pointer and the writer, and that each output stays among the live records, moves one record at a
time and starts its frames in record order.

Calendar
--------

At cycle ``t`` input ``i`` faces output ``(i + t) mod 4``. When ``t mod 4`` is 0 every input faces itself
and sends nothing. The crossbar registers its outputs, so an egress sees a word one cycle after
its input sent it, and every egress reads its SRAM in the cycle after phase 0, when no word can
arrive. Each input-output pair gets one 32-bit word every four cycles, 2.7 times the line rate, so
the crossbar never arbitrates and an egress never stalls it.

Supervision and host port
-------------------------

The sender (``crs_sup_tx``) builds each 60-byte frame on the fly from a 6-bit byte counter and the
fields of the frame being sent, and holds no frame buffer. A round loads the node frame first and
pulses ``sup_walk_start`` when ``MODE.redbox_on`` is set. The proxy walk then hands over one MAC at a
time. The sender raises ``sup_proxy_ready`` only while no frame is loaded, and the walk waits for
each frame to leave before it offers the next proxy.

* The round timer counts ticks since the last round start in 16 bits and saturates. The first
  round waits for a tick with the reboot interval over and ``MODE.ring_on`` set. A later round
  starts in the first cycle in which the count has reached ``SUP_INTERVAL`` and the previous round
  is over. A round held back by a long walk or by ``MODE.ring_on`` does not wait for the next tick.
* A round is over when the node frame has left, the walk has ended (``sup_walk_done``) and the
  last proxy frame has left.
* The supervision sequence number is a 16-bit counter taken when a frame is loaded. ``SUP_TX`` is
  pulsed in the cycle after the load.
* A proxy handed over while ``MODE.ring_on`` or ``MODE.redbox_on`` is clear is taken and dropped.
  The walk always runs to its end.

The mux (``crs_host_mux``) sits between ``s_host`` and ingress 3. It switches to the sender only
at a boundary of the host stream, and only when no host beat is waiting on ingress 3. The stream
into the ingress therefore never changes under a stalled beat. ``s_host_tready`` is low for the whole
supervision frame. When a supervision frame ends, the host goes first if it has a frame waiting,
which bounds its wait to one supervision frame.

The mux also keeps the owed cycles of `Ingress buffer`_. It counts the bytes of every frame it
passes, adds the bytes missing from a short last word at ``tlast``, takes one off in every cycle
without a beat, and caps the count at three. While cycles are owed, ``s_host_tready`` is low after
the first byte of a host frame. A supervision frame has 60 bytes, so it owes nothing, and it is never
held, so a host frame that waited behind one still enters right after its last byte. The cap is
reached only after a frame of one byte, which stores nothing. Every longer host frame repays what
is owed before its second byte, so it ends owing only its own missing bytes.

Ingress 3 discards everything up to its first ``tlast`` after the init walk. A supervision frame
sent before the host has sent anything would be lost in that discard. To avoid this, the mux sends
one beat with ``tlast`` and ``tuser`` set into ingress 3 as soon as the init walk ends, which closes
the ingress discard at once, and discards the host's first frame itself. The host's ``RX_TRUNC`` for
that frame is therefore counted at the end of the init walk.

The receivers (``crs_sup_rx``), one per ring port, watch the beats that ingress 0 and 1 accept. They
parse on the fly with a byte counter and the last two bytes, shift every position past the
outer EtherType by four bytes when a VLAN tag is present, and capture SA, the TLV 23 MAC and an
optional TLV 30 MAC. The good end is decided on the last beat and registered. In the next cycle the
SA and ``MODE.ring_on`` checks are applied and the op is written to a two-entry queue.
``crs_sup_rx_merge`` takes the two queues round robin into one registered op toward the lookup
engine.

* A receiver mirrors the ingress discard of the first frame after reset.
* A receiver does not see a truncation by ingress buffer overrun or by a full op queue, because
  neither can happen on a ring input under the arbitration rules.
* The receiver queue cannot fill, so no op is dropped. A ring input runs at line rate, so a
  supervision frame (60 bytes or more) ends at least 224 cycles after the previous frame on that
  input. The merged op is taken by the lookup within 66 cycles, because it waits at most for the
  slot it is raised in, the op in flight, the few headers that arrive meanwhile, one turn of the
  five other requesters at its priority, and a node write buffer that drains in every cycle without
  a node read. An op therefore leaves its receiver queue within two such waits (134 cycles), and a
  push finds at most one op queued. Bound checkers assert the 66-cycle and 160-cycle waits and the
  room at every push. A formal check of the 66-cycle wait, bounded at depth 70, sits beside the
  header check in ``formal/issue/crs_issue.sby`` (task ``sup``), and the 160-cycle wait is asserted
  in simulation only.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``sup_walk_start``
     - ``crs_sup_tx``
     - lookup engine
     - pulse, start one walk over the proxy table
   * - ``sup_proxy_valid``, ``sup_proxy_mac``
     - lookup engine
     - ``crs_sup_tx``
     - one live confirmed proxy, held until ``sup_proxy_ready``
   * - ``sup_proxy_ready``
     - ``crs_sup_tx``
     - lookup engine
     - the sender takes the proxy offered
   * - ``sup_walk_done``
     - lookup engine
     - ``crs_sup_tx``
     - pulse after the last proxy of the walk
   * - ``sup_op_valid``, ``sup_op_data``
     - ``crs_sup_rx_merge``
     - lookup engine
     - supervision op (``CRS_SUP_*`` fields), held until ``sup_op_ready``
   * - ``sup_op_ready``
     - lookup engine
     - ``crs_sup_rx_merge``
     - the lookup engine takes the op

Latency budget
--------------

Byte 23 arrives about 62 cycles after byte 0 at line rate, which leaves 34 cycles of the 96-cycle
target.

.. list-table::
   :header-rows: 1

   * - Step after the last header byte
     - Budget in cycles
   * - capture and request
     - 2
   * - arbitration wait
     - 8
   * - issue to decision back at the ingress
     - 7
   * - crossbar slot wait and register
     - 4
   * - queue write and cut-through read
     - 5
   * - editor to first output byte
     - 3
   * - margin
     - 5

Registers
---------

The register slave (``crs_csr``) holds one write and one read in flight. Address and data are
registered as they are accepted, and the write is applied in the next cycle, merged with the old
value under ``wstrb``. A read is sampled into ``rdata`` in the cycle after its address is held, so
the read mux over plain registers and windows ends in a flop and no decode sits on the AXI4-Lite
outputs. A counter read waits for its op in the counter engine (see `Counters`_).

``crs_csr`` keeps the address decode, the write merge and the read mux, and its submodules hold the
state:

* ``crs_csr_axil``, the AXI4-Lite channels and their holding registers;
* ``crs_csr_regs``, the configuration registers, the tick, the stash fill and the interrupts;
* ``crs_csr_staging``, the rule and policer staging registers and the load sequence, with one
  ``crs_csr_command`` for ``RULE_CMD`` and one for ``POL_CMD``;
* ``crs_csr_table``, the table window;
* ``crs_csr_counters``, the event and rule counters.

Rules and policers are written through staging flops in ``crs_csr`` and reach the classifier on
these signals:

.. list-table::
   :header-rows: 1

   * - Signal
     - Timing
   * - ``rule_wr_valid``, ``pol_wr_valid``
     - one-cycle pulse in the cycle after an accepted commit or policer write, with index and staged
       values held beside it
   * - ``rule_rd_index``, ``pol_rd_index``
     - level, the index field of ``RULE_CMD`` or ``POL_CMD``
   * - ``rule_rd_*``, ``pol_rd_*``
     - registered in the classifier and the policers, the row of the index one cycle earlier
   * - ``cfg_default_action``
     - level, ``DEFAULT_ACTION``

A load moves the read index in the cycle after acceptance. The classifier or the policers register
the row in the next cycle, and the staging flops take it one cycle after that. We hold the write
response and stall the write channel for those two cycles, so firmware that reads the staging
registers after the response always sees the loaded entry. The ``C > rho`` check of a policer write compares the staging flops in the write
cycle and turns the response into SLVERR, so ``pol_wr_valid`` never carries a refused rate pair.

The table window sets ``busy`` and ``tbl_req_valid`` together. ``tbl_req_valid`` drops on
``tbl_req_ready`` and ``busy`` on ``tbl_rsp_valid``, which also loads the ten ``TBL_DATA`` words.

Counters
~~~~~~~~

The event counters and the rule counters live in one fakeram7_256x32 in ``crs_csr_counters``. Word
``n`` holds event counter ``n`` and word ``128 + 4r + k`` holds counter ``k`` of rule ``r`` (frames,
bytes, policer drops). That is 96 event words and 96 rule words, and the other 64 words are never
touched. Events do not go to the RAM directly. Each used word has a small pending count in flops,
and a sweep merges the pending counts into the RAM.

* Every event vector bit is registered once and counts into a 9-bit pending count. The top builds
  the 112-bit vector from the ingress, lookup, queue and editor slices, with the classifier's
  per-port drops at ``16p + 7``.
* The rule hit and byte events from the lookup are registered once as well. A hit counts into the
  rule's 8-bit frame count and, when policed, its 8-bit policer-drop count. A byte update adds its
  length into the rule's 20-bit byte count through one shared adder, because at most one byte
  update comes per cycle.
* A sweep op takes two cycles. In the first the RAM reads the word, and the pending count is copied
  into the op and restarted from the event of that cycle. In the second the RAM word plus the copy
  is written back. The sweep walks the 192 used words in address order, one op per word.
* A register read of a counter reads its RAM word between two sweep ops and copies the pending
  count without changing it. The sum goes to ``rdata`` in the next cycle, while the next sweep op
  already reads the RAM. No merge is in flight when a read starts, so the RAM word and the pending
  count always belong together. The read waits at most for the end of a sweep op and answers 3 or
  4 cycles after acceptance, one or two cycles later than other reads.
* The RAM is not reset. The first pass after reset writes every used word with its pending count,
  one word per cycle and without a read. A register read in that pass adds the RAM word only when
  the pass has already written it.
* Unused event indices are answered 0 by the read decode in ``crs_csr`` without a RAM read.

The sweep order is fixed. Up to 96 event lines can pulse in every cycle while the RAM completes one
merge every two cycles, so no priority order keeps up with the sum of the events, and the bound has
to come from the period in which every word is visited. A fixed order gives that period with no
comparators. The pending widths follow from the worst case below.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Worst case
   * - register reads between two sweep ops
     - 1, and at least two sweep ops between two reads, because the next read reaches the counters
       at the earliest four cycles after the previous one read the RAM, when the second sweep op
       since then is in its write cycle
   * - cycles between two merges of one word by the sweep
     - 480 (192 sweep ops of two cycles and 96 read cycles)
   * - first pass after reset
     - 256 cycles (192 writes and at most 64 read cycles)
   * - cycles from a word's write in the first pass to its first merge
     - 484. For the word at step ``j`` that is the other ``191 - j`` writes with one read cycle per
       three writes, then ``j + 1`` sweep ops with one read cycle per two ops, at most 482
   * - events of one line between merges
     - 484, one per cycle, in a 9-bit count (511)
   * - rule hits or policer drops between merges
     - 242, one every other cycle, in an 8-bit count (255)
   * - rule bytes between merges
     - 242 frames of at most 4,095 bytes (the width of the length field), 990,990, in a 20-bit
       count (1,048,575)

The checker ``crs_csr_counters_checker`` keeps its own unbounded count of every word's events since
its last merge. It asserts that the count taken by a sweep op or added by a register read equals
it, that it never passes the word's capacity, that no word waits more than 484 cycles, that the
first pass ends within 256 cycles, and the two facts the bound rests on: rule hits and byte updates
never come in consecutive cycles, and register reads of the RAM are at least four cycles apart. The
unit bench (``dv/unit/counters``) drives every event line in every cycle with back-to-back
register reads and checks every read against its own counts.

Counter timing
~~~~~~~~~~~~~~

The specification ties every counter to a port handshake with a bound in cycles. Each bound comes
from the pipeline as follows, and the larger ones leave room for arbitration waits.

* Register path. A unit registers its event, ``crs_csr`` registers the whole vector once more, and
  the pending count takes it at the end of that cycle. A read takes the pending count one or two
  cycles after acceptance, so it includes every event that a unit registered at least one cycle
  before the read was accepted, and none that a unit registers two cycles after it or later.
* Outputs (4 cycles). The editor registers ``TX_FRAMES``, ``TX_ERR`` and ``PRED_MISMATCH`` in the
  cycle after the last beat is accepted, so a read accepted two cycles after the beat includes them.
* Header (64 cycles). A header op issues at most 40 cycles after byte 23, because its policer
  check two cycles after issue falls within 42, and its events leave the lookup 7 cycles after
  issue (``RX_FRAMES`` leaves the ingress one cycle later), so a read accepted 49 cycles after byte
  23 includes them.
* Queue drops (64 cycles). An egress answers admission one cycle after the first word arrives, at
  most 50 cycles after byte 23, and registers the drop with the answer, so a read accepted 52
  cycles after byte 23 includes it.
* End of frame (96 cycles). An end op issues at most 58 cycles after the cycle that follows the
  last beat, because its debit six cycles after issue falls within 66 cycles of the beat. Its
  events (``RULE_BYTES``, ``STASH_OVF``, ``TWIN_LOSS`` and ``NODE_REFUSED``) leave the lookup at most
  six cycles after issue, so a read accepted 66 cycles after the last beat includes them. The
  ingress registers ``RX_BAD_FCS``, ``RX_SIZE_ERR``, ``RX_TRUNC`` and ``RX_RUNT`` two cycles after
  the beat.
* Supervision ops (256 cycles). A receiver queues the op two cycles after the last beat. The op
  leaves the queue within 160 cycles and is issued within 66 more (``a_queue_wait`` and
  ``a_issue_wait``), and ``SUP_RX`` leaves the lookup one cycle and ``NODE_REFUSED`` five cycles
  after issue, so a read accepted 234 cycles after the last beat includes both.

The two issue bounds, 40 cycles for a header op from its byte 23 and 58 cycles for an end op from
the cycle after its last beat, are asserted on every input by ``a_header_issue`` and ``a_eof_issue``
in ``crs_ingress_checker``. Each includes the two cycles that an op raised in an issue slot waits
because the arbiter grants from registered requests. A host header op can wait behind its own
previous end op, which is the longest case, and a ring end op waits for room in the node write
buffer. An end op waits at the head of its op queue for the admission results of its frame's first
words, which leave within 47 cycles of byte 23 (``a_first_word_wait``, see `Ingress buffer`_).
``make formal`` checks the header bound on the arbiter as built, with the ingress op queues, the
admission results and the write buffer room replaced by assumptions (see the test plan, Issue wait
check). The check is bounded at depth 52, and the end op bound is not decided within
the time of the target, so neither bound is proved. The check's assumptions are weaker than the
specification's port environment, and under them an end op can wait 57 cycles within depth 60,
with this arbiter and with one that grants from the requests of the same cycle. Whether the
block can reach that is not known, so the end op bound rests on simulation alone.

Interrupts
~~~~~~~~~~

Status bits are set from the registered event vector, and ``POLICER_DROP`` from the registered
policer-drop event, so every bit rises two cycles after its event like the counters. ``irq`` is
registered from ``IRQ_STATUS & IRQ_ENABLE``. The counter bench's ``irq_window`` test places single
events of every kind that sets a status bit up to four cycles either side of an ``IRQ_STATUS``
read, and checks that a read accepted after the event's cycle sees the bit and one accepted before
it does not.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Macros
   * - egress buffer
     - 4 x 4,096 x 39
     - two fakeram7_2048x39 per output
   * - history ways
     - 4 x 256 rows
     - see ``crs_ram_sp``
   * - node ways
     - 4 x 128 rows
     - see ``crs_ram_sp``
   * - proxy ways
     - 4 x 256 rows
     - see ``crs_ram_sp``
   * - page links, frame links
     - 4 x 256 x 8 each
     - one fakeram7_256x32 each per output
   * - event and rule counters
     - 256 x 32, 192 words used
     - one fakeram7_256x32
   * - ingress buffers, free page maps
     - flops
     -

Every array over 4,096 bits goes through ``crs_ram_sp``, which tiles the ASAP7 fakeram macros. The
link RAMs are smaller and set ``FORCE_MACRO``, because 2,048 bits of flops with their read
multiplexer take more area than one fakeram7_256x32 (8.36 x 42.0 um). The models in ``rtl/macros``
are our own behavioral models of those macros for simulation.

Layout
------

The whole block is too large for a layout on our machines, so ``make pnr`` routes one unit at a
time (``TOP=crs_xbar RTL_LIST=rtl/crs_redbox.f`` and so on). Every unit runs from the same
``syn/config.mk`` and ``syn/constraints.sdc``, and each is timed as it would sit in the block.

Port budgets
~~~~~~~~~~~~

Every port is timed against a virtual clock ``io_clk`` of the same 3.0 ns period, whose edge is the
ideal edge at the ``clk`` port. The clock trees of a unit and of its neighbours start there, so a
path between two units splits at the boundary into two halves that add up to the cycle.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay
     - Minimum delay
   * - inputs
     - 1,500 ps
     - 200 ps
   * - ``rst_n``
     - 1,000 ps
     - 200 ps
   * - outputs
     - settled by 1,500 ps
     - held to 200 ps

* A sending unit's own clock insertion (50 to 500 ps) lies inside its 1,500 ps and its 200 ps,
  because its output checks run on its propagated clock. The receiving unit captures on its own
  propagated clock, so each side is timed with the tree it really has.
* ``clk`` carries 50 ps of uncertainty for setup and hold. ``io_clk`` carries none, so a path
  between units is charged the uncertainty once, at the capturing flop.
* A path from an input through logic alone to an output has no budget and must be registered on
  one side. ``make synth`` lists every such path.
* ``rst_n`` comes from the reset register of the top level through buffers only, so it arrives by
  1,000 ps. This leaves 500 ps for the outputs that ``rst_n`` gates without a flop, because no
  transfer may pass in the first cycle of a reset: the ingress ``s_tready``, the editor's
  ``s_ready`` and ``m_tvalid``, the AXI4-Lite ready signals and the host input's ready.
* ``rst_n`` is a synchronous reset, so it is timed into every flop data pin from the same 1,000 ps
  and 200 ps as the outputs it gates. The clock gate enables take ``!rst_n`` and are timed from it
  as well.

Floorplan
~~~~~~~~~

* The core is square at 25% utilization. The egress queue's core is at 45% with an aspect ratio
  of 1.58 (about 112 x 176 um), which takes its 166.6 um tall fakeram7_2048x39 macros with their
  halo.
* A fakeram7 macro has all its pins on one long edge. The macro placer stood the queue's four
  macros side by side, with the pins of three of them in 4 um channels against the next macro.
  ``syn/queue_macros.tcl`` places them by hand instead: the buffer macros at the left and right
  edges of the core with their pins facing inward, and the link macros back to back in the middle.

Hold is repaired after clock tree synthesis and after global routing, to 20 ps past zero and to
45 ps for the egress queue and the ingress, because nothing repairs it after detailed routing and
the final extraction of those two sparse layouts makes their flop clock trees up to 38 ps faster
than the repair estimated. The repair may add up to one buffer per instance
(``syn/hold_repair.tcl``). ``make synth`` times the
netlist with ideal clocks, so its hold figure is a guide and the routed figure decides. ``make pnr``
reports setup and hold slack at each corner (WC and BC), the cells and hold buffers of the routed
unit, its utilization, its unrouted nets and the router's DRC count, and it fails on any
violation, unrouted net or negative slack.

``make gates`` runs each unit that has a bench in ``dv/gates`` on its routed netlist in Icarus,
side by side with the RTL and from X. Control outputs must be known from the first cycle after
reset and equal to the RTL's in every cycle, and data outputs must be equal wherever their valid is
set. The fakeram7 macros of the netlist run on the models in ``rtl/macros``. A netlist from
elsewhere is given with ``GATE_NETLIST`` for one unit in ``TOP``, for example a layout run in
another tree or the ``1_2_yosys.v`` of ``make synth TOP=<unit>`` for a unit that is not routed yet.
The netlist and the RTL must come from the same commit.

``make gates-top`` runs the synthesized netlist of the whole design. Icarus first takes it from X
through two resets on the ASAP7 cell models. Verilator then runs top-bench tests on it, with the
reference model and without the bound checkers. Verilator did not finish reading the netlist as
300,000 cell instances, so Yosys first replaces each cell by its Liberty function and flattens the
design into assignments and flops. The clock gate cell has no function in the Liberty file and the
fakeram7 macros have no Liberty model, so both stay instances of the models in ``rtl/macros``.
