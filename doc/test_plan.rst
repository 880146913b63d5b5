Test plan
=========

We verify the block at three levels. The top-level testbench (``crs_tb``) drives the four ports with
stream BFMs and the registers with an AXI4-Lite master, and compares every output byte, every counter
and the interrupt status with one transaction-level reference model written from the specification.
A second top (``crs_tb_ring``) puts a behavioral HSR ring of up to 64 nodes on the ring ports. The
history table has a unit testbench of its own and a bounded proof. The supervision sender, the host
input mux and the supervision receivers share a unit testbench (``crs_sup_tb``), which checks every
frame byte against the frame format of the specification and every round start against the ticks.
The lookup engine has a unit testbench (``crs_lookup_tb``) for the supervision op, the table reads
and the proxy walk, which the top level reaches only through units built beside it. It computes
table slots with its own copy of the specification's hash. The counters of the register block have
a unit testbench (``crs_counters_tb``) that pulses event lines and rule events at the highest rate
the interfaces allow and checks every counter read against its own event counts. Every bench runs from random
initial state with all bound checkers on, and tshark checks every output pcap.

Expected values come from the reference model, the ring model or the specification, never from the
design. Each test ends with ``TEST PASSED`` or ``TEST FAILED`` and a reason.

A seed fixes what a test sends. The test's own thread is the only caller of ``$urandom`` and draws in
program order. Every model that draws on every cycle, or at cycles that the design picks, takes its
numbers from a stream of its own (``crs_rng`` in ``dv/bfm/crs_rng_pkg.sv``), started from the same
seed and the model's stream number. These models are:

- the source noise and the random ``tready`` of the port models,
- the links and the traffic of the ring model,
- in the unit benches, the event lines, the idle request fields, the output sinks, the sources that
  wait on a queue's backlog, and the receivers of the proxy walk and of the ops.

We keep it that way because Verilator evaluates ``$urandom`` in a conditional expression even when
the condition is false, and draws made every cycle by the port models made the stimulus of every
random test depend on the design's timing. Note that a test which waits for the design still goes
on at a cycle the design sets, so a result that depends on time, such as a policer's refill, can
still change when the design's latency does.

Features and their tests
------------------------

.. list-table::
   :header-rows: 1

   * - Feature (specification section)
     - Tests
   * - fixed forwarding rules (Forwarding)
     - ``top rules_ring``, ``top rules_inter``, ``top rules_host``, ``top host_da_own``
   * - mode and reboot interval (Mode, Reboot interval)
     - ``top modes``, ``top mode_mid_traffic``, ``top reboot_interval``
   * - drop reasons that meet on one frame (Errors, Mode)
     - ``top drop_order``
   * - duplicate discard (Duplicate discard)
     - ``top duplicates``, ``top twins_far``, ``top twins_same_cycle``, ``ring twins_offset``,
       ``ring seq_wrap_slide``, every ``history`` test
   * - pending records (Pending records)
     - ``ring twin_pending_fcs``, ``ring seq_corrupt_ahead``, ``top refused_twin``,
       ``top twin_refused_dirs``, ``history twin_pending``, ``history refused``,
       ``history random_refused``
   * - stash, relocation and aging (Table capacity and aging)
     - ``history full_set``, ``history evict_twin``, ``history forget`` and their ``_reloc`` forms,
       ``history set_race``, ``history set_race_aged``, ``history set_race_touch``,
       ``history forget_flight`` (forget time 1 with a tick inside the bypass window),
       ``history sweep_starve`` (relocation in every idle slot past two wraps of the tick stamp),
       ``top aging``, ``top hist_stash_overflow``, ``top hist_stash_victim`` (the victim of a full
       stash across three sets),
       ``ring ring_768`` (stash
       high-water mark from ``HIST_STASH``), ``ring history_crowd``
   * - table hashing (Table hashing)
     - ``top node_set``, ``top proxy_set``, ``top table_window``, ``history set_race``,
       ``ring history_crowd``
   * - node and proxy tables (Node and proxy tables)
     - ``top node_full``, ``top proxy_full``, ``top proxy_seq_seed``, ``top proxy_bad_fcs``,
       ``top node_set``, ``top proxy_set``, ``top learn_race``, ``ring proxies_512``,
       ``ring proxy_return``, ``ring proxy_fcs_leaves_none``
   * - supervision op into the node table (Supervision, Receiving)
     - ``lookup sup_learn``
   * - table windows (Table windows)
     - ``lookup table_read``, ``lookup read_load`` (answer within 200 cycles under back-to-back ops),
       ``top table_window``
   * - removal of stale node and proxy entries (Registers, Node and proxy tables)
     - ``top sweep_stale`` (entries read before their forget time and up to past the removal
       bound, with every input at its highest op rate)
   * - proxy walk for supervision rounds (Supervision, Sending)
     - ``lookup proxy_walk``, ``lookup walk_relearn`` (a proxy that ages out and is learned again
       during a walk is handed over once), ``lookup walk_marks`` (six walks after relearning into
       a way and into the stash and a confirmation two walks late, each proxy once per walk),
       ``lookup walk_swap`` and ``top sup_walk_swap`` (a proxy marked in one walk is swapped into
       the stash during the next and back into a way after it, and the walk after that hands it
       over)
   * - host supervision frames to A and B only (Host frames)
     - ``lookup host_sup``
   * - op issue from requests registered a cycle earlier
     - ``lookup issue_phase`` (every requester raised in every phase of the issue slots, never
       granted in the cycle it is raised, granted within two cycles when the engine is idle)
   * - egress queues (Egress queues)
     - ``top quota_three_max``, ``top line_rate_all``, ``top random_dense``, ``top host_stall``,
       ``top oversize_class``, ``top line_rate_pairs``, ``top line_rate_twins``,
       ``top admission_classes``, ``egress random``, ``egress random_line``, ``egress random_fast``
       (frame data, order, ``tuser`` and held-error drops at the host output of one queue and
       editor), ``egress priority`` (the next frame chosen after the last beat, express first),
       ``egress drop_stream`` (good 60-byte frames offered within 64 cycles of the last beat while
       dropped held frames are taken before them), ``top express_priority``,
       ``top express_priority_all``, ``top maxf_cut_normal`` and ``top maxf_cut_express``
       (predicted interlink frames past the normal or express maximum leave A and B at line rate
       cut after the reserved pages with ``tuser`` set, or at a prediction inside those pages,
       never padded to a longer prediction, and held frames past it are dropped),
       ``top maxf_cut_past_prediction`` (frames longer than a prediction that ends at or past the
       last kept byte leave unpadded and count no ``PRED_MISMATCH``)
   * - egress editing and prediction (Egress editing)
     - ``top pred_mismatch``, ``top latency_inter_ring``, ``top host_short_inter``,
       ``top maxf_cut_normal``, ``top maxf_cut_past_prediction``, ``egress short_pred``
       (interlink frames of both classes, plain and VLAN-tagged, that end short of their
       prediction leave ring output A at their own length, or padded to 60 bytes, plus the tag,
       with ``tuser`` set and ``PRED_MISMATCH`` counted, also with ``MAXF_EXP`` at 60 and a
       prediction of 1,500), ``top express_short_pred`` (express frames shorter than their
       prediction end at their own last byte)
   * - cut-through frames shorter than their prediction (Egress editing, Length prediction)
     - ``top pred_short_all`` (every predicted type, plain and VLAN-tagged, to A and B in both
       classes), ``top pred_short_held`` (host frames and interlink frames of unknown length),
       ``top pred_short_maxf`` (``MAXF_NORM`` and ``MAXF_EXP`` at 60 and 100),
       ``top pred_short_burst`` (frames back to back at line rate), ``top pred_short_bound``
       (the express bound with normal traffic at the same output)
   * - errors (Errors, Truncation)
     - ``top errors``, ``top oversize_class``, ``top trunc_counts``
   * - supervision rounds, frames and host injection (Supervision, Host frames)
     - ``supervision sender``, ``supervision sender_busy_host``, ``supervision sender_modes``,
       ``supervision sender_back_to_back``, ``supervision sender_short_host``,
       ``supervision sender_registers`` (``MAC_LO``, ``MAC_HI`` and ``SUP_DA`` written during frames)
   * - supervision reception (Supervision)
     - ``supervision receiver``
   * - reset (Clock and reset)
     - ``top reset_mid_traffic``, ``top reset_marker``, ``top reset_sources_active``
   * - registers (Registers, Command registers, Requests that meet)
     - ``top smoke``, ``top registers``, ``top registers_wstrb``, ``top csr_commands``
   * - C register header against the RTL map and the reset values (Registers)
     - ``top register_header``, and ``make lint`` compiles ``sw/crs_regs.h`` with ``-Wall -Werror``
   * - supervision sending (Supervision, Sending)
     - ``top sup_rounds``, ``top sup_reboot``, ``top sup_mode``, ``top reset_access``,
       ``top sup_proxy_relearn`` (a proxy aged out and learned again during a round),
       ``top sup_mac_write`` (``MAC_LO``, ``MAC_HI`` and ``SUP_DA`` written while frames are built)
   * - supervision reception (Supervision, Receiving)
     - ``top sup_rx``, ``top sup_rx_busy`` (twins on A and B at line rate among data frames),
       ``top sup_rx_load`` (frames at line rate on A and B together under load)
   * - table windows and firmware calls (Table windows, Firmware calls, Table hashing)
     - ``top table_windows``, ``top sup_rx``, ``top reset_access``
   * - interrupts (Interrupts, Requests that meet)
     - ``top irq_bits``
   * - mode writes from every mode to every mode (Mode)
     - ``top mode_set_all``, ``top mode_mid_traffic``
   * - latency target (Latency)
     - ``top latency_ring``, ``top latency_inter_ring``, ``top host_stall``
   * - at most once, at least once, on a ring (Duplicate discard)
     - ``ring ring_768``, ``top random``
   * - classifier (Classifier, Rule counters)
     - ``top cls_fields``, ``top cls_priority``, ``top cls_actions``, ``top cls_commit_traffic``,
       ``top cls_random``, ``top cls_registers``
   * - counters at the highest event rate, reads in the first cycles after reset, byte counter wrap
       (Counters, Rule counters, Requests that meet)
     - ``counters stress``, ``counters reset``, ``counters wrap``
   * - policers (Policers)
     - ``top cls_policer``, ``top cls_actions``, ``top cls_registers``, ``top cls_random_police``
   * - requests that meet, reset inside the init walk, a whole buffer taken, full express queues
       (Requests that meet, Clock and reset, Egress queues)
     - ``top cov_requests``, ``top cov_reset_walk``, ``top cov_buffer_full``, ``top cov_express_full``,
       ``top cov_policer_write``
   * - errors on ring B, a host frame kept off the ring (Errors, Reboot interval)
     - ``top cov_ring_b_errors``, ``top cov_reboot_host``
   * - express latency bound (Express latency bound)
     - ``top express_latency``, ``top express_latency_60``, ``top express_worst`` (the bound's
       terms realized at one output), ``top express_short_pred`` (``M_i`` of frames shorter than
       their prediction), ``top express_priority`` (strict priority), ``top express_priority_all``
   * - counters under load, read in time and across reset (Counter timing, Registers, Clock and
       reset)
     - ``top counters_storm``, ``top counters_reset``, ``top counters_load``, ``top trunc_counts``,
       ``top hist_stash_victim``
   * - the host input at one byte per cycle and between supervision frames (Supervision, Sending,
       Counter timing)
     - ``top host_full_rate``, ``top host_full_rate_odd``, ``top host_sup_wait``,
       ``top host_back_to_back``, ``top host_back_to_back_odd``, ``top sup_host_back_to_back``

``sweep_stale`` learns a node on A and a proxy on the interlink in each of three rounds, among
traffic at the highest op rate of the removal bound in Registers: supervision frames at line rate
on A and B (a rule keeps them off the host), 60-byte frames at line rate from the interlink, and
60-byte frames with a foreign SA from the host at one byte per cycle. ``TICK`` is 1,024 cycles and
both forget times are 4 ticks. Each entry's slot is read through ``TBL_CMD`` over and over from its
learning until 2,000 cycles past its bound. A read answers for one moment between its write and
the read that sees ``busy`` clear, and the age it shows places the tick at which the age reaches
the forget time, so the reads together pin that tick to within one read. A read that finds the
slot empty before that tick, or the entry present once the bound has passed since it, fails the
test, and so does an entry read valid again after it was gone. The log gives the longest time
from the forget time to the first read without the entry, per table, beside the bound.

Supervision in the top testbench
--------------------------------

The testbench follows the registers as they cross the AXI4-Lite bus and keeps, for every
supervision round, a window from the earliest cycle a tick may have started it to the cycle by
which one certainly has. The model gives a round this node's next sequence numbers when its window
opens, and corrects the count once the round has settled to the frames it really sent on A, because
a proxy that changes inside the window may or may not be in it. A round settles only after A has
been idle for 200 cycles, because its frames wait in the normal queue of A behind frames already
there, and rounds that overlap meanwhile add up their tolerances. At the end of a test, every frame
with our SA and payload EtherType 0x88FB that the model did not predict as a host frame is taken out
of the ring outputs and checked:

* byte by byte against the frame the model builds from one value of ``MAC_LO``, ``MAC_HI`` and
  ``SUP_DA`` held between the round's earliest start and the frame's first byte on A, and A
  against B;
* supervision sequence numbers from 0 after each reset, with a gap only where a MAC write dropped
  a frame for its SA, which is then counted ``SA_DROP`` on the host;
* round by round against the model's live confirmed proxies, each proxy once;
* its first byte on A within the round's window plus the latency allowed by the test, or later
  only while A sent frames back to back from the end of the window;
* no sequence number on A taken by two frames, host or supervision.

The freedoms the specification leaves are kept as follows.

* A proxy learned, confirmed or removed from 600 cycles and two ticks before a round until as long
  after the round's last frame on A may be in it or not, because the model forgets an aged proxy up
  to a few hundred cycles after the design does.
* The gap between two rounds is checked against ``SUP_INTERVAL`` only when neither first frame
  waited on A behind another frame.
* A round's sequence numbers may be higher by the number of host frames decided while its window
  was open, and those host frames may take numbers on either side of the round.
* Only the supervision tests (``sup_rounds``, ``sup_reboot``, ``sup_mode``, ``reset_access``) require a
  round whose window has closed. Other tests check every round that is sent but accept a missing
  one, so that they do not depend on the supervision unit.

``SUP_TX``, the host ``RX_FRAMES`` and the ring ``TX_FRAMES`` are then counted from the frames
checked. Table entries are found through the hash functions of Table hashing, by reading the four
candidate slots and the stash of a MAC.

Colliding MACs come from the specification's hash functions, implemented a second time in
``dv/model/crs_table_hash_pkg.sv``. The mix is a permutation, so the MACs that share all four rows
of a given MAC are found by running it backwards from final values that differ in bits 47 to 32. The
reference model places node and proxy entries by the same functions, so it predicts a refusal when
the four candidates and the stash of a set are full.

The line-rate tests give each output exactly one input's stream of 60-byte frames. An output
busy fraction (cycles with ``tvalid`` high over the measuring window) must then be 60 beats per
224 cycles, which is 0.268, or 3/8 of the wire once the 24 bytes of preamble, FCS and gap are
added. The window starts 20 frame times after the first frame and cuts a frame period anywhere at
each end, so the tolerance is two frames of 60 beats over the window. With twins on both ring
ports each ring output carries half of that.

Frames shorter than their prediction
------------------------------------

The ``pred_short`` tests check every frame of the sources under test twice. The model checks it at
the end of the test as usual, and the test itself checks it when the outputs have gone quiet,
against the frame that Egress editing gives for it. The test works that frame out from the bytes it
sent, with its own reading of Length prediction, and compares the whole output frame, ``tuser`` on
its last beat, and the rise of ``PRED_MISMATCH`` and ``TX_ERR`` at every output. The first sequence
number of each source is taken as it comes, because the model checks it within the freedom that
supervision rounds leave. Every later frame must follow it by one, with the same number on A and B.
Our own supervision frames leave a ring output in order with the host frames, because both enter at
the host input, so each one seen in between adds one more to the step of a host frame.

Most cases are chosen so that a short frame padded toward its prediction would leave the ring
outputs longer than one ended at its own last byte:

* one byte short, 1,440 bytes short (60 bytes predicted at 1,500 and 96 at 1,536), and 24 bytes
  predicted at 100, for IPv4, IPv6, GOOSE, SV, PTP and 802.3 frames, plain and with a VLAN tag;
* a short frame with a bad FCS, and multicast frames, whose host copy is padded to 60 only;
* at a class maximum of 60 and of 100 (60 and 124 bytes kept), frames and predictions on both
  sides of the kept bytes, so that the queue ends some frames and the editor ends the others;
* a burst of 16 frames back to back with ring frames from B among them at A, once with the outputs
  at line rate and once with a MAC's gap, so that each frame waits behind the one before.

Frames of 60 bytes or less predicted at 60 (ARP frames of 24 to 60 bytes among them) and exact
frames leave the same either way and are sent beside them.

Host frames and interlink frames of unknown length are held until complete, so their tag takes
the stored length whatever their length field says, and ``pred_short_held`` checks that.

``pred_short_bound`` sends 12 interlink frames of 60 bytes that claim 1,500, as one policed express
flow to A, and 8 PTP frames from B as a second flow, beside 1,500-byte host frames and 100-byte ring
frames that keep the normal queue of A busy. A drains with a MAC's gap. ``MAXF_EXP`` is 60, so no
express frame can be sent again, and the bound takes ``M_i`` of 90 and 84 wire bytes and one
1,566-byte normal frame. The test fails when an express frame at A is longer than ``M_i`` allows or
a flow's measured maximum passes its ``D_i``.

Beside the tests, the bound checkers carry the handshake, FIFO and ordering invariants of every unit,
``make formal`` checks the history pipeline (see Formal proof), and ``make model`` checks the
duplicate discard protocol and the history pipeline in Murphi.

Formal proof
------------

``make formal`` runs SymbiYosys on ``crs_history`` at 2 ways of 2 rows, a stash of 2 entries and a
window of 2 sequences (``formal/crs_history.sby``, harness ``formal/crs_history_formal.sv``). Six
source MACs are used. Five of them share one set, and the sixth sits in the other rows.

We do not start from reset, because the first stash overflow from an empty table needs 27 steps,
far past the depth a bounded run finishes in the time of the target. The table starts from any
contents that the design can hold: every valid entry sits in one of its own candidate slots, no
source is held twice, no age is above 32,767 ticks, and the pipeline and the pending records are
idle. The sweep may have waited any number of cycles up to the 16 at which relocation gives way.
Bitmaps, ages and the forget time are free, and window bases start within 8 of the watched
sequence. The tick count starts at zero, because only ages matter. A full set, a full
stash and entries about to age out are therefore all there in the first cycle.

One frame (source and sequence) is watched, chosen freely in the first cycle. The harness keeps the
directions that a good end of the watched frame has made final and the directions each port's open
copy has taken, and forgets them when a stash overflow is counted or the entry may have aged out.
Requests follow the lookup engine's rules (one op every other cycle, header and end ops alternating
on each ring port). Sequences stay within 8 of the watched one, which with a window of 2 still
reaches every window case, and table window reads are left out.

The assertions run as a bounded check with smtbmc and yices, and the covers with smtbmc and
bitwuzla, side by side. ``make formal`` fails when an assertion fails, a cover is not reached or a
task passes its 420-second time-out. Every cover is reached within the depth of the assertions, so
the assertions are checked on traces that contain each case below. ``make formal`` took between 21 s
and 100 s of wall time in three runs, both tasks side by side on a shared machine under varying load.
A copy of the design with the stage 5 bypass removed fails the first assertion at step 11.

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
     - Result
     - Concurrent SVA in the history checker
   * - a copy of the watched frame finds every committed direction duplicate
     - assert
     - holds to depth 13, bounded
     - ``a_watch_committed``
   * - a copy of the watched frame finds every direction that the other port's open copy took
       duplicate
     - assert
     - holds to depth 13, bounded
     - ``a_watch_twin``
   * - stash hit, relocation out of the stash
     - cover
     - reached at step 6
     - ``c_stash_hit``, ``c_move``
   * - entry pushed into the stash
     - cover
     - reached at step 8
     - ``c_stash_insert``
   * - stash overflow (oldest stash entry overwritten)
     - cover
     - reached at step 9
     - ``c_stash_ovf``
   * - watched copy answered with a twin open on the other port
     - cover
     - reached at step 9
     - ``c_twin_dup``
   * - watched copy answered after its commit, once with the entry in a way and once in the stash
     - cover
     - reached at step 11
     - ``c_watch_committed``
   * - watched copy answered after its entry was relocated out of the stash
     - cover
     - reached at step 13
     - none

No property is proved unbounded. An ``abc pdr`` run on an earlier form of this harness did not
converge in five minutes, and k-induction would need invariants that tie the harness to every slot, stash entry and
write in flight. The bound checker runs the same two assertions on every history testbench test,
which reach far deeper sequences, and ``a_slot_current`` and ``a_one_copy`` check the bypass and the
single copy of each source there.

Issue wait check
----------------

``make formal`` also runs a bounded check of the op issue waits that the counter bounds rest on
(``formal/issue/crs_issue.sby``, harness ``formal/issue/crs_issue_formal.sv``). The harness holds
the lookup arbiter (``crs_lookup_arb``), the supervision op merge and the two receiver queues
(``crs_sup_rx_merge``, ``crs_fifo``) as built. The ingress data paths and the tables are replaced by
free inputs under the assumptions below.

* Each ingress op queue is modelled by its count, the kind at its head and the age of every entry.
  Header and end ops alternate, and a header goes in only with two entries free, as in
  ``crs_ingress``.
* A port takes at most one byte per cycle, and frames are 60 bytes or more. An end op is therefore
  pushed at least 37 cycles after its header op, and the next header op at least 23 cycles after
  the end op. The ring inputs run slower than this in the specification (three beats in eight), so
  the assumption is weaker than the specification's port environment and holds for the host.
* An end op leaves the head once its decision and admission results are in, which is a free input
  that must rise within 16 cycles of its header op's issue. This is not proved here.
* The node and proxy write buffers lose room only after a grant of an op that posts to them (a ring
  end op or the supervision op, and an interlink op), regain it within 8 cycles and keep it until
  the next such grant. This is not proved here either.
* Supervision ops are pushed on each ring at least 224 cycles apart (a 60-byte frame and its 24
  byte times of overhead at line rate), and the register slave holds a table read until it is
  taken.
* A port may start in the middle of a frame whose header op issued before the check starts, so an
  end op can be pushed in the first cycle.

.. list-table::
   :header-rows: 1

   * - Property
     - Task
     - Result
     - Concurrent SVA
   * - a header op issues within 40 cycles of its push
     - ``header``
     - holds to depth 52, bounded, in ``make formal``
     - ``a_header_issue``
   * - an end op issues within 58 cycles of its push
     - ``eof``
     - not decided within the time of ``make formal``, so the task is not in it (see below)
     - ``a_eof_issue``
   * - the merged supervision op is taken within 66 cycles
     - ``sup``
     - holds to depth 70, bounded, in ``make formal``
     - ``a_issue_wait``
   * - no grant finds its op withdrawn, because the arbiter grants from the requests of the cycle
       before
     - every task
     - holds to the task's depth
     - ``a_ready_with_valid``, ``a_sup_ready_with_valid``, ``a_tbl_ready_with_valid``

A bounded run from reset can fail a wait bound only at a depth past the bound, so each depth is
chosen above its bound, and only tasks that finish within the 420-second time-out are in
``make formal``. The ``header`` task took 42 s and the ``sup`` task about 130 s of wall time on a
loaded shared machine, and ``make formal`` runs them one after the other beside the history tasks.

Copies of the harness with a lowered bound show that each checked property can fail, and that the
waits the check reaches grow with its depth:

* A header bound of 24 fails at step 49, and bounds of 25 and 26 hold to depth 50. A bound of 27
  fails at step 52 of depth 60, with this arbiter and with one that grants from the requests of
  the same cycle. The 40-cycle bound is therefore checked only as far as depth 52.
* A supervision bound of 30 fails at step 33.
* End op bounds of 54 and 56 fail at steps 56 and 58, so under these assumptions an end op can wait
  57 cycles within depth 60. An arbiter that grants from the requests of the same cycle fails a
  bound of 56 at step 58 as well. A bound of 58 at depth 62 was not decided in 400 s (the solver
  finished step 59). In these traces the op waits for room that the other ring's end op and the
  supervision op take in turn, while header ops and back-to-back table reads take the slots
  between. The 8-cycle room assumption, ports that take a byte in every cycle and table reads
  without a gap are weaker than the specification's environment. We have not checked whether the
  block can reach such a wait, and nothing here bounds the end op wait.

The receiver queue wait (``a_queue_wait``, 160 cycles) and the room at every push need a depth past
224 cycles and are not checked. An ``abc pdr`` run of an earlier form of the harness did not converge
in 400 s, so nothing here is proved unbounded.

Policers and the express bound
------------------------------

The model keeps each policer as a continuous bucket in 2^-16 bytes. The design refills every 32
cycles at a phase of its own and checks and debits a few cycles after the bytes the testbench sees,
so the model calls a check only when the level is clear of that band (one refill, plus 42 cycles of
refill and any debit within 66 cycles of the check). A check inside the band fails the test, because
its outcome cannot be predicted. The policer tests therefore send their frames on a fixed period
chosen so that levels alternate well clear of zero, and the period walks the ops across every
refill phase. ``POL_LEVEL_C`` and ``POL_LEVEL_P`` are read back against the same band.

The express tests send three policed express flows (ring A, ring B, interlink) to the host output in
simultaneous bursts while every input runs at line rate with normal traffic. Each flow's ``D`` is
computed from the Express latency bound, and the log shows it beside the measured maximum. The test
fails when a measured maximum exceeds its bound, when a conforming express frame is missing, or when
the flow set does not fit the express quota. The frames each policer passed are also checked against
the arrival curve of Policers, and the wire bytes each flow brings to its output against the
arrival curve of Express latency bound, both from the last policer write on, because a write fills
the buckets.

``express_worst`` builds the case the bound describes at the host output. A, B and the interlink
each send four normal frames of 1,536 bytes to the host, so its normal queue stays full, and the
host output drains at line rate with 24 byte times after every frame, as a MAC does. ``MAXF_EXP``
is 60, so every express frame takes 84 wire bytes at most. Each of the three express flows (one
policed express rule per input, sigma 925 bytes, rho 0.005 byte per cycle, C at line rate) then
sends its whole bucket of twelve 60-byte frames, and a thirteenth that its policer must drop. The
bursts start when the host output reaches beat 1,400 of a normal frame, timed from the ports so
that their first byte 23 comes a few cycles after that frame's last beat, when the output has
already chosen the next normal frame. Every express frame then waits for one whole normal frame and
for the others' bursts. In each of three rounds one flow starts 8 cycles late, so that its last
frame is the last one served. The test fails when:

* a round did not build the case (the frame ahead of its first express frame is not a 1,536-byte
  normal frame chosen at most 48 cycles before the round's first byte 23);
* a flow's measured maximum exceeds its ``D_i``, or lies a whole normal frame (4,160 cycles) or
  more below it, so that one more normal frame ahead of an express frame could go unseen;
* the host output starts a normal frame while an express frame is surely queued, or meets fewer
  such choices than the rounds' 108 express frames.

``express_short_pred`` checks that a frame shorter than its prediction takes no more than its
``M_i`` at a ring output. ``MAXF_EXP`` is 60, so one page holds an express frame. Policer 0 (sigma
925 bytes, rho 0.005 byte per cycle, C at line rate) polices an express rule for interlink IPv4
frames to A, and policer 1, with the same values, one for ring B PTP frames to A. After one frame
that makes its SA a proxy, the interlink sends twelve 60-byte frames back to back whose IPv4 total
length of 1,486 predicts 1,500 bytes, and from 2,700 cycles later ring B sends four 60-byte tagged
frames 600 cycles apart. A takes every beat. The test works out from the policer values how many
frames each policer passes (11 and 4) and fails when:

* an interlink frame leaves A other than as 66 bytes with ``tuser`` set (90 wire bytes, its
  ``M_i``), or a ring frame other than whole and good;
* A does not carry exactly the frames the policers passed, or ``PRED_MISMATCH`` of A differs from
  the interlink frames passed;
* a flow's latency at A exceeds its ``D_i`` (7,339 cycles for the ring flow, with ``M_i`` of 90 for
  the interlink flow).

The traffic after that first frame holds no normal frame and no frame longer than its prediction, so
nothing is sent again. ``D_i`` is therefore taken without the doubling that Express latency bound
gives for such frames, which makes it the tighter bound.

``cls_random_police`` draws rules as ``cls_random`` does, with the police action on about half of
them and random (sigma, rho, C) on most of their policers. The first policed rule of each round keeps
an empty policer, matches one field and sends to every output, so that every seed meets policer
drops. Nothing ensures that a policer passes frames, and seed 3 draws rules under which none does,
so it stands as a known issue. The test sends one frame at a time, and holds a frame back in steps of 100 cycles until the
model can call its policer check for every cycle in which its byte 23 can arrive. Every frame's
outputs and every rule counter are then compared with the model. The run fails when fewer than 10
frames passed a policer or fewer than 10 were dropped by one.

``express_priority`` loads the host output three times over with normal frames from A, B and the
interlink and puts express frames in between. Each express frame counts as queued 50 cycles after
its byte 23 when it cuts through, and 96 cycles after its last byte when it is held (Strict
priority). A normal frame fails the test when an express frame for its output was queued by the
cycle in which the frame before it ended there and started after it. A run in which fewer than
three express frames found the output busy fails too.

``express_priority_all`` applies the same rule to every output. All four inputs send multicast and
unicast frames, about one in six of them express, so that each output is offered three times its
rate by three inputs. Interlink express frames are of a predicted type (cut through) or not (held
toward the ring), and host frames are always held. At each frame boundary of an output, the check
sorts the express frames that had not started yet:

* an express frame whose queued-by time is at or before the last beat is surely queued, so the next
  frame must be express (a decided case);
* an express frame whose byte 23 (or last byte, when held) came before the last beat but whose
  queued-by time is later may or may not be queued, so either class may follow (an open case).

The log shows how often each outcome happened, and a run with fewer than eight decided cases at
any output fails.

Counters in time
----------------

The testbench logs every change of a model counter with the cycle of the port handshake that made
it, and checks a counter read against that log once the log has passed the read. Counter timing in
the specification gives each counter its handshake and a bound, so the value read must lie between
two counts:

* the events whose handshake came at least the bound before the read was accepted (64 cycles after
  byte 23 for the header counters and rule frame counters, 96 after the last input beat for the
  end counters, ``TWIN_LOSS``, ``STASH_OVF`` and ``RULE_BYTES``, 256 for ``SUP_RX`` and
  ``NODE_REFUSED``, and 8 after the rise of ``s_host_tready`` for the host's discarded first frame);
* the events whose handshake came no later than the cycle the read was accepted.

``NODE_REFUSED`` of a data frame has a bound of 96 cycles, but the log cannot tell it from one made
by a supervision op, so it takes 256. ``TX_FRAMES`` and ``TX_ERR`` are counted from the frame ends
seen at the outputs, with a bound of 4 cycles, and not from the model. ``DROP_EXPRESS`` and
``DROP_NORMAL`` belong to byte 23 of the refused frame, which the model knows only once the outputs
have been matched, so ``counters_load`` checks their reads at the end of the test. ``PRED_MISMATCH``,
``DROP_HELD_ERR`` and ``SUP_TX`` reads are only checked never to fall, apart from the held-error
drops of ``trunc_counts``. Every counter read is also checked never to fall below an earlier read
of the same counter.

``counters_storm`` sends runts (runs of up to 220 one-byte runts among them), bad-FCS, size-error
and truncated frames on all four inputs back to back at one byte a cycle, among frames that a
passing policer, a policer never written, a drop rule, an empty egress mask and a catch-all rule
count. The outputs are always ready and carry at most about two thirds of the bytes, so no queue
fills and the model calls every duplicate. A second round runs with ``MODE.redbox_on`` clear. Counters are read
all the time, a third of the reads on the busiest ones, and at the end every event counter and
rule counter word is compared with the model. The test fails when the stimulus did not change six
counter words in one cycle, one word in 40 cycles running, or every kind of event it aims at.
``counters_reset`` resets the block in the middle of such traffic and reads every counter word
from the first cycle after reset, through the init walk, until 700 cycles later. Every read before
``tready`` rises must be 0, and the host's discarded first frame may count from the rise of
``tready``. Counter wrap at 32 bits takes 2^32 events and is not tested.

``trunc_counts`` sends frames of 1,600 to 2,000 bytes one at a time on every input, all matching one
policed rule. ``RX_TRUNC`` and ``RULE_BYTES`` are read all the time from before the cut until 136
cycles after the last beat, and the test fails unless at least six reads fall between the cut and
the last beat of each frame, where ``RX_TRUNC`` must not show the frame yet. For the interlink and
host frames, whose copies toward ring A are held and dropped, ``DROP_HELD_ERR`` of ring A must not
move before the beat of byte 1,535 and must show the drop 352 cycles after the last beat. At the end
``RULE_BYTES`` must hold 1,536 bytes per frame and the policer levels must show a charge of 1,560
wire bytes (1,566 for a frame that gains a tag).

``counters_load`` offers every output three times its rate, as ``express_priority_all`` does, with
bad FCS on some ring frames, and reads output, queue drop and other counters all the time. A
``DROP_EXPRESS`` or ``DROP_NORMAL`` read must lie between the frames refused at that output whose
byte 23 came 64 cycles or more before the read and those whose byte 23 came no later than it. The
test fails when fewer than 20 drop reads met a refusal inside its bound.

``host_full_rate`` sends 300 frames of 60 bytes from the host at one byte per cycle, with
``tvalid`` high throughout and byte 0 of each frame in the cycle after the last beat of the one
before. They carry our SA and an unknown unicast DA, so each goes to A, B and the interlink, and
about one in eight ends with ``tuser``. ``host_full_rate_odd`` does the same with 60 frames of 25
bytes, 60 of 61 bytes and 180 of 24 to 200 bytes. A rule counts the host's IPv4 frames, and the
host's ``RX_FRAMES`` and ``RX_BAD_FCS`` and the rule's ``RULE_FRAMES`` and ``RULE_BYTES`` are read all
the time against Counter timing. The outputs are always ready but cannot keep up with the host, so
queue drops may happen and must be counted. The log gives the longest wait of the host and, per
counter, the longest time a read showed an event still uncounted, beside its bound.

``host_back_to_back``, ``host_back_to_back_odd`` and ``sup_host_back_to_back`` cover the same host
rates with stimulus of their own, and check the host's wait between frames against 60 cycles.

``host_sup_wait`` runs rounds with ``TICK`` at 10, ``SUP_INTERVAL`` at 40 and two proxies while the
host sends 150 frames of 60 to 179 bytes with 10 idle cycles after each. Before the host starts,
the rounds run at an interval of 200 ticks until the model has settled them. The test fails when the host
waits more than 60 cycles to start a frame, or when fewer than 10 host frames waited 30 cycles or
more behind a supervision frame. Each frame of a round waits for a host frame boundary, so the
rounds run longer than their interval and the round windows of the testbench do not hold. Round
start times and counts are therefore not checked in this test. The host's ``RX_FRAMES`` also counts
supervision frames, so a read of it must lie between two sums:

* the host frames of its bound and the supervision frames that started on A before the read;
* the host frames up to the read and ``SUP_TX`` read just after it.

The lower sum is loose, because supervision frames wait behind host frames in the queue of A, so
the header timing of host frames in this test rests on ``RULE_FRAMES``.

``MAXF_NORM`` is 256 in this test, so that the normal queue of A keeps room for every supervision
frame.

``hist_stash_victim`` fills the ways and the shared stash with three sets of sources, one frame at a
time nine ticks apart, so that the model can place every entry as the specification does. The model
then names the victim of each overflow, and after each one the test reads every candidate slot of
the three sets and all eight stash slots and compares them with the model. The cases are a victim
from another set than the new source, an entry from the ways older than every stash entry (it still
takes the victim's slot), and a victim that entered the stash last, by relocation after another
member of its set was refreshed. At the end a stash member sends a duplicate in every direction,
which must leave its age and its slot as they were.

Queue admission
---------------

The model keeps, for each output, the frames it admitted with their reservation, and after their
last word the pages they kept. The egress acts on the first and last words, up to 50 cycles after
the byte 23 and the tlast that the model sees, so the model decides a frame 50 cycles after its byte
23 against two bounds of the pages taken:

* the upper bound counts every frame that may be ahead of it, at its full reservation unless it
  ended more than 50 cycles before;
* the lower bound counts only frames surely admitted ahead of it and still stored, less two pages
  that the head frame may have read out. It exists only for an output whose ``tready`` the test
  holds low, because the model does not see frames leave.

A frame that fits under the upper bound is admitted and one that does not fit under the lower bound
is refused. Any other frame may go either way. It is optional at that output, and each one missing
must be counted in ``DROP_EXPRESS`` or ``DROP_NORMAL`` of its class there. A ring frame gives its
direction back to the history only for a certain refusal, so a test that can reach an uncertain one
sends no twins. ``admission_classes`` fills each class to its quota and the free pages to below one
maximum frame at held outputs, where every outcome is exact, holds a reservation with a stalled host
frame, and then drives both classes into refusal under load, where the counters must account for
every missing frame.

Coverage
--------

Every bench is built with line coverage of the design and with cover points, so ``make test`` leaves
one coverage data file per test, and ``make coverage`` merges them without running anything again.
Testbench files take no line coverage (``dv/coverage.vlt``), because Verilator's line points changed
the result of a testbench ``?:`` that calls string methods. It fails when a
listed test left no data from the bench binary now in place (a crash, a time-out, or a run of an
older build), when a file of ``rtl/`` is under 90% of its lines or of its branches, when an exclusion
has no reason or matches nothing, or when a cover point of the table below is not hit. Tests in
``dv/tests/known_issues.list`` add their data when they leave any.

* Lines are Verilator's line figures, taken from ``verilator_coverage --write-info``.
* Branches are the arms of every ``if`` (the implied ``else`` included), every ``case`` item and
  every ``?:``. We count them from the merged data file, because the ``BRDA`` lines of the
  ``.info`` file hold only lines with two or more points and count plain blocks as branches.
* An arm or a line is hit when any instance in any bench took it, so the four ingress, queue and
  editor instances count as one file.
* ``dv/tests/coverage_exclusions.txt`` leaves out a file, a line (``file:line``) or a bin of a cover
  group, each with its reason.

Cover points
------------

A cover property counts the hits of all its instances. A cover group must hit every bin that is not
excluded. ``make coverage`` prints the hits of each.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
     - Hit when
   * - ``cg_event``
     - ``crs_redbox_cover``
     - each counter of Counters counts an event (bin ``counter[n]`` for counter ``n``)
   * - ``cg_edit``
     - ``crs_redbox_cover``
     - a frame starts at an editor with each edit of Egress editing, with and without a VLAN tag
       (ring to ring, insertion, removal, and the plain pass toward the interlink and host), and a
       complete frame is sent again after a long prediction (``resend``)
   * - ``cg_reset``
     - ``crs_redbox_cover``
     - ``rst_n`` falls during the init walk, inside a frame on each input and on each output, and each
       input offers a beat and the AXI4-Lite master a request in the first cycle after reset
   * - ``c_read_write_same_register``
     - ``crs_redbox_cover``
     - a read and a write of one register are accepted in the same cycle
   * - ``c_counter_read_with_event``
     - ``crs_redbox_cover``
     - a counter read is accepted in a cycle with an event of that counter
   * - ``c_mode_write_with_decision``
     - ``crs_redbox_cover``
     - the mode changes in a cycle with a header decision
   * - ``c_rule_commit_with_decision``
     - ``crs_redbox_cover``
     - a rule commit meets a header decision
   * - ``c_policer_write_with_hit``
     - ``crs_redbox_cover``
     - a policer write meets a rule hit
   * - ``c_irq_event_with_clear``
     - ``crs_csr_checker``
     - an interrupt event meets a write to ``IRQ_STATUS``
   * - ``c_staging_read_during_load``
     - ``crs_csr_checker``
     - a read is accepted while a rule or policer load is pending
   * - ``c_table_write_while_busy``
     - ``crs_csr_checker``
     - ``TBL_CMD`` is written while a table read is busy
   * - ``c_read_written_in_init``, ``c_read_unwritten_in_init``
     - ``crs_csr_counters_checker``
     - a counter read in the first pass after reset finds its RAM word written, and not yet written
   * - ``c_take_with_event``, ``c_bytes_take_with_update``
     - ``crs_csr_counters_checker``
     - a pending count is taken in a cycle with an event of its own, on an event line and on a rule's
       bytes
   * - ``c_host_pause_in_frame``
     - ``crs_redbox_cover``
     - the host input has paused 1,000 cycles inside a frame while an output sends (review case 2)
   * - ``c_admission_refused``
     - ``crs_redbox_cover``
     - an output refuses a frame at admission (review cases 7 and 15)
   * - ``c_history_stash_used``
     - ``crs_redbox_cover``
     - the history stash holds an entry (review case 4)
   * - ``c_node_stash_write``, ``c_proxy_stash_write``
     - ``crs_lookup_checker``
     - an op writes a node or proxy entry into its stash
   * - ``c_node_move``, ``c_proxy_move``
     - ``crs_lookup_checker``
     - a relocation moves a node or proxy entry from the stash into a way
   * - ``c_third_walk``, ``c_stash_step``
     - ``crs_hash_table_checker``
     - a third proxy walk starts, so a walk parity comes round again, and a walk hands over a proxy
       from the stash
   * - ``c_swap_old_mark``
     - ``crs_hash_table_checker``
     - relocation swaps a proxy that still carries the previous walk's mark into the stash
   * - ``c_walk_step``
     - ``crs_egress_queue_checker``
     - the page walker steps through the links of a dropped or kept frame while pages are returned
   * - ``c_walk_beside_reads``
     - ``crs_egress_queue_checker``
     - the page walker runs while the reader starts the next frame
   * - ``c_link_port_busy``
     - ``crs_egress_queue_checker``
     - a page link read is not granted in its cycle
   * - ``c_head_link_wait``
     - ``crs_egress_queue_checker``
     - the head of a ready queue waits for its frame link
   * - ``c_watch_committed``
     - ``crs_history_checker``
     - a pending record is watched while its committed entry is live
   * - ``c_sweep_due``
     - ``crs_history_checker``
     - the aging sweep has waited 20 cycles for its row, so relocation gives way to it
   * - ``c_table_sweep_due``
     - ``crs_hash_table_checker``
     - a node or proxy sweep is due and has held its row for 4 cycles, so relocation and the walk
       give way to it
   * - ``c_cut_sent``
     - ``crs_egress_queue_checker``
     - the queue hands the editor the last word of a frame it ended at its reserved pages
   * - ``c_marked_end``
     - ``crs_egress_editor_checker``
     - the editor sends the last beat of a frame marked as ended at its reserved pages
   * - ``c_short_own_end``, ``c_short_padded``
     - ``crs_egress_editor_checker``
     - a frame that gains a tag ends short of its prediction, at its own last byte of 60 or more,
       and after padding to 60 bytes
   * - ``c_stash_insert``, ``c_stash_hit``
     - ``crs_history_checker``
     - an op puts a history entry into the stash, and an op finds its entry there
   * - ``c_move``
     - ``crs_history_checker``
     - a relocation moves a history entry out of the stash (review case 3)
   * - ``c_twin_dup``
     - ``crs_history_checker``
     - a twin finds the direction held by the other port's open record
   * - ``c_behind``, ``c_stash_ovf``, ``c_twin_loss``
     - ``crs_history_checker``
     - a frame behind the window, a stash overwrite and a pending-twin loss
