Cornsilk-RedBox interface specification
=======================================

Cornsilk-RedBox joins non-redundant devices to an HSR ring (IEC 62439-3, clause 5). It has two ring
ports (A and B), an interlink toward the non-redundant LAN and a host port toward the local CPU, all
8-bit AXI4-Stream, and an AXI4-Lite register slave. This document states what is seen at those ports
and registers. Where it and any other document disagree, this one decides.

We number the ports 0 (ring A), 1 (ring B), 2 (interlink) and 3 (host). Every counter index, mask
bit and register field below uses that numbering.

Clock and reset
---------------

The block has one clock, ``clk``, at 333 MHz, and one synchronous active-low reset, ``rst_n``. There
is no other clock domain, so a reset of the block's only domain is a reset of everything, and the
rest of this section describes it.

While ``rst_n`` is low, every ``s_*_tready`` is low, every ``m_*_tvalid`` is low and the AXI4-Lite
slave accepts nothing. Every register takes its reset value and every counter clears.

After ``rst_n`` rises:

* The AXI4-Lite slave accepts a transfer from the first cycle. Register writes made during the init
  walk take effect as usual.
* The table RAMs are not reset. An init walk writes every history, node and proxy entry invalid. It
  takes 256 cycles. ``STATUS.init_done`` reads 1 and every ``s_*_tready`` may rise from the end of the
  walk. Neither happens before cycle 256 after reset ends, and both have happened by cycle 300.
* When ``tready`` rises, each input discards beats up to and including the first beat with
  ``tlast``. That frame is counted as a truncation (``RX_TRUNC``) and raises no other event, even
  when the port was idle, because the MAC is usually inside a frame by then. On the host input the
  count is made when ``tready`` rises, before the discarded frame has ended.
* Every output first sends one beat with ``tdata`` 0, ``tlast`` 1 and ``tuser`` 1, and only then its
  first frame. A receiver that was inside a frame when reset hit ends that fragment as bad. A
  receiver discards everything up to and including this beat. The beat is in no counter.
* The reboot interval starts (see `Reboot interval`_).

An output that was inside a frame when ``rst_n`` fell stops in the middle of it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``
     - in
     - 333 MHz clock
   * - ``rst_n``
     - in
     - synchronous reset, active low
   * - ``s_ring_a_*``, ``s_ring_b_*``, ``s_inter_*``, ``s_host_*``
     - in
     - AXI4-Stream: ``tdata[7:0]``, ``tvalid``, ``tready``, ``tlast``, ``tuser``. ``tuser`` is
       sampled on the ``tlast`` beat only and means the MAC found a bad FCS.
   * - ``m_ring_a_*``, ``m_ring_b_*``, ``m_inter_*``, ``m_host_*``
     - out
     - AXI4-Stream of the same shape. ``tuser`` on the ``tlast`` beat tells the MAC to send the
       frame with a bad FCS.
   * - ``s_axil_*``
     - in/out
     - AXI4-Lite slave, 12-bit byte address, 32-bit data, ``awprot`` and ``arprot`` ignored
   * - ``irq``
     - out
     - level interrupt, high while any enabled interrupt status bit is set

Frames on the streams carry no preamble and no FCS. A 1 Gb/s MAC moves one byte every 8/3 cycles,
so at line rate ``tvalid`` is high three cycles in eight and a frame is followed by 24 byte times
(64 cycles) of preamble, FCS and inter-frame gap.

The ring and interlink inputs keep ``tready`` high after the init walk and never stall. The host
input may deassert ``tready`` at any beat, and the host may pause ``tvalid`` anywhere. Behind frames
whose lengths are not multiples of four bytes, the host input holds ``tready`` low for up to three
cycles just after the first byte of a host frame. Outputs may pause ``tvalid`` inside a frame when
the next word has not arrived yet, and every output honours ``tready`` at every beat.

Frame formats
-------------

Stream length
~~~~~~~~~~~~~

The length of a frame is the number of beats from DA to the last byte, with no FCS. The minimum
is 60 bytes. An input frame of more than 1,536 bytes is truncated (see `Truncation`_).

HSR tag
~~~~~~~

The HSR tag is six bytes: EtherType 0x892F, a 16-bit path word and a 16-bit sequence number, all
big-endian. It follows SA, or the VLAN tag (0x8100 and TCI) when there is one.

.. list-table::
   :header-rows: 1

   * - Path word bits
     - Field
   * - 15:13
     - NetId
   * - 12
     - LanId, 0 on ring A and 1 on ring B
   * - 11:0
     - LSDU size: the frame length less 14, less 4 more with a VLAN tag (the bytes from the path
       word to the end of the frame)

Only the ring ports parse an HSR tag. On the interlink and host ports 0x892F is an ordinary
EtherType.

Parse window and header fields
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decision for a frame is taken on its first 24 bytes (bytes 0 to 23): DA, SA, the VLAN TCI when
bytes 12 and 13 are 0x8100, the HSR tag, and the payload EtherType (the type after the VLAN and HSR
tags). A frame is multicast when bit 0 of DA byte 0 is set, and broadcast when DA is all ones. A
supervision frame is a tagged ring frame whose payload EtherType is 0x88FB.

Length prediction
~~~~~~~~~~~~~~~~~

A frame from the interlink that gains an HSR tag must carry a correct LSDU size before its tail has
arrived. For the payload types below the length is read inside the parse window. With ``h`` equal
to 14, or 18 with a VLAN tag, the predicted length is the larger of 60 and:

.. list-table::
   :header-rows: 1

   * - Payload EtherType
     - Predicted length
   * - 0x0800 IPv4
     - ``h`` + total length (payload bytes 2 and 3)
   * - 0x86DD IPv6
     - ``h`` + 40 + payload length (payload bytes 4 and 5)
   * - 0x0806 ARP
     - ``h`` + 28
   * - 0x88B8 GOOSE, 0x88BA SV
     - ``h`` + length (payload bytes 2 and 3)
   * - 0x88F7 PTP
     - ``h`` + messageLength (payload bytes 2 and 3)
   * - below 0x0600 (802.3 length)
     - ``h`` + that length

A predicted length over 1,536, or any other type, leaves the length unknown. A frame with an unknown
length that gains a tag is held until complete (see `Egress queues`_).

Supervision frame
~~~~~~~~~~~~~~~~~

A supervision frame has DA 01-15-4E-00-01-XX (XX from ``SUP_DA``), SA the sender's MAC, an HSR tag,
EtherType 0x88FB, a 16-bit word of SupPath (bits 15:12, 0) and SupVersion (bits 11:0, 1), a 16-bit
supervision sequence number, TLV type 23 length 6 with the node's or proxy's MAC, for a proxy TLV
type 30 length 6 with the RedBox MAC, TLV type 0 length 0, and zero padding to 60 bytes before the
tag is counted.

Supervision
-----------

Sending
~~~~~~~

The block sends supervision rounds. A round is one frame for this node (TLV 23 with our MAC, no TLV
30), then one frame for each live confirmed proxy (TLV 23 with the proxy's MAC, TLV 30 with our MAC).
Every frame of a round has SA equal to our MAC and a supervision sequence number one above the
previous frame's, starting from 0 after reset. A proxy is in a round at most once. A proxy that is
learned, confirmed, removed or aged while a round runs may or may not be in it, and the order of
the proxies in a round is free. An interlink frame whose SA is already a live proxy refreshes that
proxy and does not count as learning it, and a proxy that the table moves between slots is still
the same proxy.

* The first round starts at the first tick after the reboot interval ends and ``MODE.ring_on`` is
  set. Each later round starts ``SUP_INTERVAL`` ticks after the previous one started, or when the
  previous one ends if that is later.
* No round starts while ``MODE.ring_on`` is clear. A later round held back by it starts as soon as
  the bit is set again, without waiting for a tick. With ``MODE.redbox_on`` clear a round has no
  proxy frames. A write to ``MODE`` while a round runs applies to the proxy frames not yet built.
  When ``ring_on`` is cleared while a round runs, which of its frames not yet built are still sent
  after the bit is set again is free, and the next round holds every live confirmed proxy.
* A frame is 60 bytes as built: DA, SA, EtherType 0x88FB, SupPath and SupVersion, the sequence
  number, the TLVs and zero padding. It enters the host input at a frame boundary and is decided
  there as a host frame with payload EtherType 0x88FB (see `Host frames`_), and it counts in the
  host's ``RX_FRAMES``. It gains an HSR tag with this node's sequence number, so it leaves on
  each ring port as 66 bytes with LSDU size 52.
* While a supervision frame enters, ``s_host_tready`` is low. A host frame already started is never
  interrupted, and the host waits at most one supervision frame (60 cycles) between two of its own
  frames.
* A frame built while a host frame enters therefore waits for that frame's last byte, and the frames
  of one round can alternate with host frames. After that the frame waits in the output queues like
  a host frame, so the ports show the round start only through ``SUP_TX``, and a frame leaves A and
  B later than its build by a time that depends on the host and output traffic.
* The classifier acts on a supervision frame as on any host frame, class included, so it goes in
  the normal class unless its action selects express.
* Each frame built is counted ``SUP_TX``.
* A frame takes ``MAC_LO``, ``MAC_HI`` and ``SUP_DA`` as they are in the cycle it is built, and a
  later write changes only the frames built after it. A write of ``MAC_LO`` or ``MAC_HI`` between
  the build and the frame's decision at the host input leaves the frame with a foreign SA, so it is
  dropped and counted ``SA_DROP`` on the host. It still counts ``SUP_TX`` and the host's
  ``RX_FRAMES``, takes none of our sequence numbers, and its supervision sequence number appears on
  neither ring port.

Receiving
~~~~~~~~~

A supervision frame received on A or B makes a supervision op when all of these hold:

* it carries an HSR tag, with or without a VLAN tag before it, and its payload EtherType is 0x88FB;
* it ends good (no bad FCS, size error or truncation) and its input is on (``MODE.ring_on``);
* its SA is not our MAC;
* the first TLV is type 23 with length 6.

The op learns or refreshes the TLV 23 MAC in the node table as a node learned from supervision: it
sets the arrival port in ports seen and that port's last seen time, and stores the RedBox MAC when
the next TLV is type 30 with length 6 (otherwise it clears it). It does not change the frame counts.
A new node it cannot learn is refused and counted as for data (``NODE_REFUSED``). Each op is counted
``SUP_RX``. The frame itself is forwarded and delivered by the forwarding rules like any other
supervision frame, and both copies of a frame make an op.

Forwarding
----------

Every frame of 24 bytes or more gets a decision on its header. The decision names the outputs the
frame goes to, or a single drop reason. The fixed rules below come first. A classifier action
(`Classifier`_) then applies, then the mode bits and the reboot interval, then duplicate discard.
The reason counted for a dropped frame is the first that applies in the order of the table in
`Errors`_.

Ring frames with an HSR tag
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A frame whose SA is this node's MAC or a proxy's MAC came back around the ring and is removed.
  A proxy that is still provisional (see `Proxy table`_) removes it only when its SA is not a known
  ring node.
* Otherwise it is forwarded to the other ring port, unless DA is this node or a proxy.
* It is delivered to the host if DA is this node or multicast.
* It is delivered to the interlink if DA is a proxy, multicast, or a unicast address other than our
  own that is not known as a ring node.
* A supervision frame is delivered to the host and never to the interlink. It is forwarded under
  the DA rule above.
* A frame whose NetId differs from ``NET_ID`` is not delivered to the host or the interlink, but is
  still forwarded. It is counted ``RX_BAD_PATH``.
* Each of the three directions (forward, interlink, host) is subject to duplicate discard.

Ring frames without an HSR tag
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

They are delivered by DA as above and never forwarded. They are not subject to duplicate discard
and are counted (``RX_UNTAGGED``). Removal by SA applies to them too.

Interlink frames
~~~~~~~~~~~~~~~~

* SA is learned as a proxy. A frame whose SA cannot be learned is dropped (``SA_DROP`` on the
  interlink, ``PROXY_REFUSED``). An SA cannot be learned when the proxy table holds its 512 live
  entries, or when its four candidate slots and the 8-entry stash are all taken by live entries.
* DA equal to this node goes to the host only.
* DA equal to a proxy is local traffic and is dropped (``LOCAL_DROP``).
* Anything else gains an HSR tag with the proxy's sequence number and goes to A and B. A multicast
  frame also goes to the host, without a tag.

Host frames
~~~~~~~~~~~

* SA must be this node's MAC, or the frame is dropped (``SA_DROP`` on the host).
* DA equal to a proxy goes to the interlink only.
* DA equal to a known ring node goes to A and B.
* Multicast and unknown unicast go to A, B and the interlink. Our own MAC counts as unknown here.
* A frame with payload EtherType 0x88FB (supervision) goes to A and B only.
* Host frames that go to the ring gain an HSR tag with this node's sequence number.

Sequence numbers
~~~~~~~~~~~~~~~~

This node has one 16-bit sequence counter and each proxy has its own. Both start at 0 after reset.
A frame takes the counter of its SA (a host frame this node's, an interlink frame its proxy's) and
increments it only when its decision sends it to A or B. The same number goes to both ring ports.
A new proxy's counter starts from the value of this node's counter when the proxy's first frame is
decided, so a relearned proxy does not restart behind the windows that other nodes hold for it as
long as ``PROXY_FORGET`` is longer than their history forget time. Otherwise a proxy that has sent
more frames than this node can be relearned while another node still holds its window, and it then
starts behind that window.

Mode
~~~~

With ``MODE.ring_on`` clear, nothing is accepted from or sent to ports A and B. With
``MODE.redbox_on`` clear, nothing is accepted from or sent to the interlink, and proxy learning
stops. A frame whose only outputs are removed by the mode is dropped and counted ``MODE_DROP`` on
its input. The mode is tested on the outputs that the rules above give by DA, after the egress
mask, even for a frame that is also removed for its SA (our own or a proxy's frame back from the
ring, a host frame with a foreign SA, an interlink frame whose SA cannot be learned). Because the
mode comes first in the drop order, such a frame is counted ``MODE_DROP`` when the mode removes
every one of those outputs, and by its SA otherwise.

A write to ``MODE`` applies to every frame whose byte 23 arrives after the write response. A frame
whose byte 23 arrived earlier may be decided under the old or the new mode, and a frame already
decided finishes as decided.

Reboot interval
~~~~~~~~~~~~~~~

Our sequence counters restart after reset. For ``REBOOT`` ticks after reset, frames this block
originates (host frames, interlink frames and supervision frames) are kept off A and B, so that the
other nodes have forgotten our old sequence numbers before we send new ones. ``STATUS.reboot_active``
is high during the interval. A write to ``REBOOT`` applies at once, so a value at or below the
ticks already passed ends the interval. The interval runs once after each reset, and a write after
it has ended does not start it again. A frame left with no output by it is counted ``REBOOT_DROP``. Frames
taking no ring port are unaffected, and no sequence number is taken for a frame kept off the ring.

Classifier
~~~~~~~~~~

The classifier has 32 ternary rules over a 128-bit key. Until rules are written, every frame takes
the default action, which changes nothing and selects the normal class. The key layout, from the most
significant bit: DA (127:80), SA bits 39 to 0 (79:40), payload EtherType (39:24), VLAN TCI (23:8,
zero when untagged), ingress port (7:6), and the flags HSR tag (5), VLAN tag (4), supervision (3),
multicast (2), broadcast (1) and LanId (0). An action has an egress mask (ANDed with the fixed
result), express class, host copy, skip duplicate discard, drop and police.

A rule matches when every key bit whose mask bit is 1 equals the rule's value bit. A rule whose
``valid`` bit is clear never matches, and a valid rule with an all-zero mask matches every frame.
The lowest matching index wins, and a frame that matches no rule takes ``DEFAULT_ACTION``. For an
untagged frame the payload EtherType is the type at bytes 12 and 13, or at 16 and 17 after a VLAN
tag. The HSR tag flag and LanId are zero for a frame without an HSR tag, and only ring frames can
carry one.

The action applies to the outputs left by the fixed rules:

* The egress mask is ANDed with them. For a ring frame, clearing the other ring port's bit removes
  the forward direction, and clearing port 2 or 3 removes that delivery.
* Host copy adds the host output when the fixed rules did not remove the frame (own frame, foreign
  SA, unlearnable SA, local traffic). It is added after the egress mask, even when the mask clears
  port 3, and also to a ring frame with a foreign NetId. For a ring frame this is the host direction
  and takes part in duplicate discard. A copy of a frame that gains a tag toward the ring leaves on
  the host without a tag. Host copy on a host frame does nothing.
* Express puts the frame in the express queue of every output it reaches.
* Skip duplicate discard takes the frame past the sequence history table. It is neither tested nor
  recorded, so a later twin is not discarded because of it.
* Drop drops the frame (``CLS_DROP`` on its input). A rule counts its frame before the drop.
* Police checks the rule's policer (see `Policers`_).

Mode, reboot interval and duplicate discard then apply as for any frame. A frame that the egress
mask leaves with no output is dropped and counted ``NO_TARGET``.

A rule is written through staging registers and a commit (``RULE_CMD``). The commit replaces
value, mask and action in one cycle, so no lookup sees part of a rule. A commit applies to every
frame whose byte 23 arrives after the write response, as a ``MODE`` write does. A load of a rule
that has not been committed since reset returns 0 in value, mask and action.

Rule counters
~~~~~~~~~~~~~

Each rule has three 32-bit counters that wrap (``RULE_FRAMES``, ``RULE_BYTES``, ``RULE_POLICED``).
``RULE_FRAMES`` counts every frame that the rule matched at its header, whatever happens to it
afterwards. ``RULE_BYTES`` adds the stream length of each matched frame that left the lookup with at
least one output after duplicate discard, at its end of frame. For a truncated frame that is the
length kept (see `Truncation`_). A twin discarded as a duplicate in every direction is not counted
in ``RULE_BYTES``. ``RULE_POLICED`` counts frames the rule's policer dropped. Frames that take the
default action are counted nowhere in this group.

Policers
~~~~~~~~

Each rule has one policer with a committed bucket and a peak bucket. Every policer quantity is in
egress wire bytes: ``w = max(L, 60) + 24`` for a frame of stream length ``L``, plus 6 when the frame
gains a tag at any output. ``L`` of a truncated frame is the length kept (see `Truncation`_). The
express latency bound uses the same units for the service rate, so a set of flows that fills an
output on the wire is never taken as one that fits.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Register
     - Unit
   * - committed depth ``sigma``
     - ``POL_SIGMA``
     - bytes, 1 to 1,048,575
   * - committed rate ``rho``
     - ``POL_RHO``
     - 2^-16 byte per cycle (line rate, 3/8 byte per cycle, is 24,576)
   * - peak rate ``C``
     - ``POL_PEAK``
     - 2^-16 byte per cycle
   * - peak depth ``P``
     - none
     - fixed at 1,566 bytes, the largest frame in wire bytes

A policer write (``POL_CMD``) sets both buckets full, the committed level to ``sigma`` and the peak
level to ``P``. Reset sets every level to 0, so a rule with ``police`` set drops every frame until its
policer is written. A load of a policer that has not been written since reset returns 0 in
``sigma``, ``rho``, ``C`` and both levels. A write with ``C`` at or below ``rho`` answers SLVERR and
changes nothing. Levels keep 16 fraction bits, and ``POL_LEVEL_C`` and ``POL_LEVEL_P`` show them
rounded down to whole bytes. Every 32 cycles each policer gains 32 times its rate in each bucket,
capped at the bucket's depth. A refill that meets a debit on the same policer is merged with it, so
neither is lost. The cap applies to the refill and the debit is taken after it, so a full bucket
that meets a debit ends at its depth less ``w``. A policer write in the same cycle as a refill or a
debit of that policer sets the buckets full, less the debit.

* Header. A frame whose winning rule has ``police`` set passes only when both levels are above zero.
  Otherwise it is dropped, counted ``CLS_DROP`` on its input and ``RULE_POLICED`` on the rule, and
  raises ``POLICER_DROP``. The policer check comes after the fixed rules, the rest of the action and
  the mode, so a frame that they drop or leave with no output is not checked. It comes before the
  reboot interval and duplicate discard, so a frame that the policer drops is never tested in the
  sequence history table.
* End of frame. Each passed frame that left the lookup with at least one output after duplicate
  discard subtracts ``w`` from both levels at its end, good or bad. A twin discarded as a duplicate in
  every direction, or a frame dropped for any other reason, subtracts nothing.

The phase of the refill is free. A frame's check takes place within 42 cycles after its byte 23 is
accepted, and its debit within 66 cycles after its last byte, so a level seen from the ports is known
to within one refill and the ops still on their way.

Each input issues a frame's end before its next header, so at most one passed frame per input is
not yet debited. The wire bytes that one rule's policer passes in any ``t`` cycles therefore satisfy

``A(t) <= min(sigma + rho*(t + 32), P + C*(t + 32)) + n*1,566``

where ``n`` is the number of inputs whose frames the rule can match (at most 4). This is the
(sigma, rho, C) arrival curve that `Express latency bound`_ uses, with a committed burst
``sigma_eff = sigma + 32*rho + n*1,566`` and a peak burst ``b = P + 32*C + n*1,566``. The peak burst
is not zero, because a frame is counted whole when it passes and ``P`` lets one maximum frame
through at once.

Duplicate discard
-----------------

The sequence history table keeps, for each source MAC seen on the ring, a 16-bit window base and
three 64-bit bitmaps, one per direction: forward, interlink and host. Bit ``i`` of a bitmap stands for
sequence ``base + i`` modulo 65,536. The table holds 1,024 entries (four ways of 256) and a stash of
8. Only tagged ring frames use it.

Header test
~~~~~~~~~~~

For a frame from source S with sequence ``q`` and wanted directions ``W`` (the directions it takes
after every other rule), let ``d`` be ``(q - base) mod 65,536``.

* ``d`` below 64: the frame is in the window. A direction whose bit is set is a duplicate and is not
  taken. The bits of the directions taken are set at once, as pending bits of the arrival port.
* ``d`` from 64 to 32,767: the frame is ahead of the window. No direction is a duplicate. The entry
  is not changed at the header. The frame's sequence and directions are held only in the arrival
  port's pending record.
* ``d`` of 32,768 or more: the frame is behind the window and is a duplicate in every direction. It
  is dropped and counted ``BEHIND``, not in the per-direction counters.
* S not in the table: no direction is a duplicate, and nothing is written at the header. The
  frame is held in the pending record as for a frame ahead of the window.

A frame that wants no direction is not tested at all: it is not counted, notes no twin and makes no
pending record. A frame behind the window notes no twin either.

A frame that is a duplicate in some directions still goes to the others. A frame that is a
duplicate in every direction it wanted is dropped. Each direction found duplicate is counted on the
arrival port (``DUP_FWD``, ``DUP_INTER``, ``DUP_HOST``). A direction not wanted is neither tested nor
set, so a frame dropped for any other reason leaves no trace and its twin is still accepted.

The test also compares the frame with the other ring port's pending record. A record with the same
source and sequence makes each of its directions a duplicate. The record notes a twin only for the
directions that the twin wanted and the record took.

Pending records
~~~~~~~~~~~~~~~

Each ring port has one pending record (source, sequence, directions taken, in-window or ahead, twin
noted) from a frame's header to its end. A frame that wanted at least one direction and is not behind
the window makes a record, even when every direction was a duplicate.

* A good end commits the record. For a frame that was ahead of the window or new, the window slides
  so that its sequence becomes bit 63 (a shift of 64 or more clears the bitmaps), or the entry is
  created with that window, and its directions are set. The window slides, or the entry is
  created, even when the record took no direction, because an intact copy of that sequence has been
  seen. If another frame has moved the window meanwhile, the commit applies the directions as a
  header test at that moment would.
* A bad end (bad FCS, size error or truncation) clears the record's bits that are still in the
  window, and changes nothing else. If the record noted a twin, one pending-twin loss is counted
  (``TWIN_LOSS``) and raises its interrupt.

So a corrupted sequence number never moves a window, and only the corrupted copy is lost.

An output that refuses the frame at admission (see `Egress queues`_) takes its direction back. At the
frame's end, good or bad, the bit of each refused direction is cleared as for a bad end, so a later
twin can still take it. The forward direction belongs to the other ring port's output, the interlink
and host directions to their outputs. At a good end, one pending-twin loss is counted when a
direction noted for a twin was refused.

Table capacity and aging
~~~~~~~~~~~~~~~~~~~~~~~~

A new source takes a free or stale slot among its four candidates, the lowest way first. Every
header test or commit that writes an entry updates its age, and an entry's age (``TBL_DATA`` word 3)
counts the ticks since that last update. A frame that is a duplicate in every direction it wanted
writes nothing at its header. At its end it leaves the entry and its age as they were, unless its
record was held ahead of the window or for a new source. A good end of such a record writes the
entry as `Pending records`_ says and stamps its age. An entry whose last update is ``HIST_FORGET``
ticks or more in the past is forgotten.

When all four candidates are live, the new source takes the slot of the oldest of them, the one
whose last update lies furthest in the past. That entry moves to the stash with its window and age,
into the lowest free or stale stash slot. When all eight stash entries are live, the oldest stash
entry is overwritten. Oldest again means the entry whose last update lies furthest in the past,
among all eight and whatever set it belongs to. How long an entry has been in the stash, and the
order in which entries entered it, play no part. The entry coming from the ways takes the
overwritten slot even when it is older still. Each overwrite is counted ``STASH_OVF`` and raises its
interrupt.

In lookup slots that no op takes, a stash entry can move back to its ways. It goes into a free or
stale candidate slot, or trades places with the oldest live candidate when that candidate's last
update lies further in the past than its own. A move keeps both entries' windows and ages, and the
entry from the ways takes the stash slot that was left. A move never overwrites and is not counted.
A stash entry whose four candidates are live and younger than itself therefore stays in the stash.

A frame's header test takes place within 42 cycles after its byte 23 is accepted, and its commit or
clear within 66 cycles after its last byte, like the policer check and debit of the same frame.

Each header and end-of-frame op has one time, the number of ticks up to and including the second
cycle after it issues. It measures every age against that time and stamps what it writes with it.
This holds for an entry whose write is still in the pipeline as for one in the table, so with
``HIST_FORGET`` at 1 an op finds an entry forgotten as soon as a tick separates its time from the
time of the op that last wrote the entry, however closely the two ops follow each other.

An insert sees the table as every op issued before it has left it, ages included, however closely
it follows them. Two new sources of one set that commit in back-to-back ops therefore never take the
same slot. When several entries share the oldest age, which of them goes is free.

Table hashing
~~~~~~~~~~~~~

The history, node and proxy tables take the candidate rows of a MAC from one mix of its 48 bits. A
MAC is the 48-bit number whose most significant byte is the first byte on the wire (DA byte 0 or SA
byte 0), and bit 0 is its least significant bit. The mix starts from ``x = MAC`` and runs four
rounds, ``r = 0`` to 3, of three steps each:

#. ``x = x ^ K(r)``, where ``K(r)`` is the low 48 bits of ``(r + 1) * 0x9E3779B97F4A7C15``
   computed modulo 2^64.
#. Each of the twelve nibbles of ``x`` (bits ``4n + 3`` down to ``4n``) is replaced by ``S`` of its
   value, from the table below.
#. ``x = x ^ rotl(x, 7) ^ rotl(x, 22)``, where ``rotl(x, k)`` rotates the 48-bit value ``k`` bits
   toward its most significant bit.

======  =  =  =  =  =  =  =  =  =  =  =  =  =  =  =  =
Nibble  0  1  2  3  4  5  6  7  8  9  A  B  C  D  E  F
``S``   C  5  6  B  9  0  A  D  3  E  F  8  4  7  1  2
======  =  =  =  =  =  =  =  =  =  =  =  =  =  =  =  =

The row of a MAC in way ``w`` (0 to 3) is bits ``8w + 7`` down to ``8w`` of the final ``x`` in the
history and proxy tables, and bits ``8w + 6`` down to ``8w`` in the node table, so a MAC's node row
is its proxy row without bit 7. Two examples follow.

.. list-table::
   :header-rows: 1

   * - MAC
     - Final ``x``
     - Rows of ways 0 to 3
   * - 00:00:00:00:00:00
     - ``0x8C0C5651A627``
     - 0x27, 0xA6, 0x51, 0x56
   * - 02:60:00:00:01:05
     - ``0xD40AFC22EA62``
     - 0x62, 0xEA, 0x22, 0xFC

Every step can be undone, so the mix is a permutation of the 48-bit values. The MACs that share all
four history or proxy rows with a given MAC are exactly those whose final ``x`` differs from its own
in bits 47 to 32 only, and they can be found by running the mix backwards.

The candidate slots of a MAC are its rows in the four ways. Two MACs with the same four rows
compete for the same slots, and the ``n``-th live entry beyond four goes to the stash.
In lookup slots that no op takes, a node or proxy stash entry moves into a free or stale candidate
slot. It may also trade places with a live candidate whose last update lies further in the past
than its own, and whether it trades, and with which such candidate, is free. A table window read
therefore finds each member of a set with more than four live entries in one of its four candidate
slots or in the stash, but not always in the slot it was first given.

Limits of duplicate discard
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* At least one copy of every frame is accepted only while the two copies of a source's frames arrive
  less than 64 sequence numbers apart. A copy that arrives later than that is behind the window and
  is discarded, as the window rule says.
* A corrupted copy whose damaged sequence number equals that of another frame from the same source
  can hold a pending record that the other frame's intact twin relies on. When the corrupted copy
  ends bad, that loss is counted as a pending-twin loss like any other.

Twins that meet
~~~~~~~~~~~~~~~

Header decisions take effect in issue order, one every other cycle. Two copies of one frame on A and
B in the same cycle, or in adjacent cycles, are decided one after the other, and exactly one of them
takes each direction. Which copy that is, is free.

Node and proxy tables
---------------------

Node table
~~~~~~~~~~

The node table holds up to 256 ring nodes, each with MAC, how it was learned (data or supervision),
ports seen (A, B), last seen on A and on B, A and B frame counts, and the RedBox MAC of its last
supervision frame. A node counts as learned from supervision from its first supervision op on, and
data frames change neither that bit nor the RedBox MAC. A good tagged ring frame that
is neither removed as our own nor dropped by the mode learns or refreshes its SA at its end and
counts on its arrival port, duplicates included. A new node is refused when the table holds 256 live nodes, or when its four candidate slots and the
8-entry stash are all taken, and every refused learning attempt is counted ``NODE_REFUSED``. A node not seen
for ``NODE_FORGET`` ticks is removed. An entry past its forget time still counts toward the 256 or
512 live entries until the aging sweep removes it, within the bound given under `Registers`_. A frame forwarded at most once stops where its two copies
meet, so nodes on one side of this block see a far sender's frames, supervision included, on one
port only.

Proxy table
~~~~~~~~~~~

The proxy table holds up to 512 proxies, each with MAC, last seen and a 16-bit sequence counter.
An interlink frame's SA is learned at its header. A new entry is provisional until the frame ends.
A good end confirms it, and a bad end removes it. A live proxy, seen within ``PROXY_FORGET`` ticks, is
never evicted, so our own frames are always recognized when they come back.

Egress queues
-------------

Each output has 16 KiB of buffer in 256 pages of 64 bytes, split into an express queue and a normal
queue. Express goes before normal, without preemption (see `Strict priority`_). Frames from one
input in one class leave an output in their arrival order. The order of frames from different
inputs is free.

* A frame joins its class queue at its first word and cuts through, unless it must be complete
  before it leaves. Those are host frames (at every output) and interlink frames that gain a tag
  with an unknown length. They join at their last word, so a slow or stalled frame never blocks
  the head of a queue.
* A cut-through frame never runs ahead of its input. An output may pause inside such a frame.
* Admission. Each class has a maximum frame size (``MAXF_EXP``, ``MAXF_NORM``) and a page quota
  (``QUOTA_EXP``, ``QUOTA_NORM``). A frame is admitted on its first word only if the class quota,
  less the pages in use and reserved by that class, covers one maximum frame of the class, and the
  free pages less every reservation cover it too. One maximum frame is the pages for one 4-byte
  descriptor word plus the frame rounded up to words. That many pages are reserved and the unused
  part is released at the last word. A frame not admitted is dropped and counted
  (``DROP_EXPRESS``, ``DROP_NORMAL`` on that output) and still reaches its other outputs.
* A frame that must be complete and ends with an error is dropped, not sent (``DROP_HELD_ERR``).
* A frame longer than its class's maximum frame size is ended with an error at the last word of the
  pages reserved for it, so it keeps at least the maximum frame size. The pages hold the frame as it
  reaches the queue, before the editor inserts or removes a tag. A frame that fits in those pages
  leaves whole and good, even past the maximum frame size. A cut-through frame that does not fit
  leaves truncated with ``tuser`` set, and a held frame is dropped. For example, a 125-byte tagged
  ring frame at ``MAXF_NORM`` 100 keeps 124 bytes and leaves the host as 118 bytes with ``tuser``
  set.

Strict priority
~~~~~~~~~~~~~~~

An output chooses its next frame no earlier than the cycle in which the last beat of its previous
frame, or of its reset beat, is accepted (``tvalid``, ``tready`` and ``tlast`` high). If an
express frame for that output is queued in that cycle, the next frame is an express frame.
Otherwise the next frame may be of either class. A frame sent again after a prediction mismatch
(see `Egress editing`_) follows its cut copy with no choice in between.

A frame counts as queued at an output no later than:

* 50 cycles after its byte 23 is accepted at its input, when it cuts through;
* 96 cycles after its last byte is accepted at its input, when it is held until complete.

Every frame, held or not, is admitted or refused within the first bound. A frame refused at
admission is never queued. The bounds are upper bounds only, and a frame may be queued earlier.

A normal frame that starts at an output is therefore in error when an express frame for that
output was queued by the cycle in which the previous frame's last beat was accepted and has not
started yet.

Egress editing
--------------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Edit
   * - ring A or B
     - ring B or A
     - none, the tag stays as received
   * - ring, tagged
     - interlink, host
     - tag removed, zero padding to 60 bytes
   * - ring, untagged
     - interlink, host
     - none, apart from padding
   * - interlink, host
     - ring A or B
     - tag inserted after SA or after the VLAN tag: 0x892F, NetId from ``NET_ID`` when the frame
       leaves the output, LanId of the output, LSDU size, sequence number. A frame shorter than 60
       bytes is first padded to 60.
   * - interlink, host
     - host, interlink
     - none, apart from padding

A frame leaving on the interlink or host port shorter than 60 bytes is padded with zeros to 60. A
frame passed from ring to ring keeps its length, because its LSDU size is fixed.

The LSDU size of an inserted tag comes from the stored length of a complete frame, or from the
predicted length of a cut-through frame. Only the ring outputs insert a tag, so only they use a
prediction. When a cut-through frame's tail disagrees with its prediction, the ring output counts
``PRED_MISMATCH`` and:

* if the frame is longer, its output ends at the predicted length with ``tuser`` set, and when its
  end arrives good the whole frame is sent again afterwards, complete, with the correct LSDU size;
* if the frame is shorter, its output ends with the frame's own last byte, or with the last byte of
  its zero padding when the frame holds fewer than 60 bytes, and that last beat has ``tuser`` set.
  The output is never padded toward the prediction, so such a frame takes its output for no more
  bytes than the frame itself (or 60) plus the inserted tag, whose LSDU size still comes from the
  prediction. A prediction of 60 bytes covers every frame of 60 bytes or less, which is padded to
  60 as usual and is no mismatch.

A frame that its queue ended at its reserved pages (see `Egress queues`_) is not sent again after
its cut copy. When the queue ends it at or before the predicted length, it leaves as the queue
ended it, unpadded, with ``tuser`` set and not counted ``PRED_MISMATCH``. It then holds the bytes of
its reserved pages less the 4-byte descriptor word, plus an inserted tag whose LSDU size still comes
from the prediction. A prediction that ends before the last of those bytes is a frame longer than
predicted, as above.

A cut-through frame whose input ended with a bad FCS, a size error or a truncation leaves with
``tuser`` set on its last beat and is counted ``TX_ERR``. Every frame sent is counted ``TX_FRAMES``.

Errors
------

The table is in drop-reason order. When several reasons apply to a frame, only the first is
counted. ``RX_BAD_PATH`` and ``RX_UNTAGGED`` stand outside that order and count every such frame
that gets a decision, beside the drop reason counted for it.

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Counter
   * - runt (ends before byte 24)
     - dropped at the input, no decision
     - ``RX_RUNT``, input port
   * - ring or interlink frame whose header finds the input's op queue full
     - dropped at the input, no decision (this needs the lookup to leave the port's ops waiting for
       about a frame time, which the arbitration rules do not allow)
     - ``RX_TRUNC``, input port
   * - first frame after reset
     - discarded at the input
     - ``RX_TRUNC``, input port
   * - mode
     - dropped
     - ``MODE_DROP``, input port
   * - host frame with a foreign SA, interlink SA that cannot be learned
     - dropped
     - ``SA_DROP``, input port
   * - own or proxy frame back from the ring
     - removed
     - ``RX_OWN``, input port
   * - interlink frame to a proxy
     - dropped
     - ``LOCAL_DROP``, interlink
   * - rule with the drop action, or its policer
     - dropped
     - ``CLS_DROP``, input port, and ``RULE_POLICED`` for a policer drop
   * - behind the window
     - dropped
     - ``BEHIND``, global
   * - duplicate
     - direction not taken, frame dropped if no direction is left
     - ``DUP_FWD``, ``DUP_INTER``, ``DUP_HOST``, input port
   * - reboot interval
     - kept off the ring
     - ``REBOOT_DROP``, input port
   * - no output left
     - dropped
     - ``NO_TARGET``, global
   * - bad HSR path (NetId)
     - not delivered, still forwarded
     - ``RX_BAD_PATH``, input port
   * - bad FCS at the end
     - error mark where cut through, dropped where held, pending bits cleared
     - ``RX_BAD_FCS``, input port
   * - LSDU size wrong
     - as bad FCS
     - ``RX_SIZE_ERR``, input port
   * - longer than 1,536 bytes, or input buffer overrun
     - ended at that point, then as bad FCS
     - ``RX_TRUNC``, input port
   * - pending-twin loss
     - the twin was already discarded
     - ``TWIN_LOSS``, global, interrupt
   * - no room in the queue
     - dropped at that output
     - ``DROP_EXPRESS``, ``DROP_NORMAL``, output
   * - complete frame with an error
     - dropped at that output
     - ``DROP_HELD_ERR``, output
   * - history stash full, new node refused, proxy refused
     - oldest stash entry overwritten, node not learned, interlink frame dropped
     - ``STASH_OVF``, ``NODE_REFUSED``, ``PROXY_REFUSED``, global, interrupt

The end status of a frame is good, truncated, bad FCS or size error. When several apply, truncation
wins over a bad FCS and a bad FCS over a size error, and only the winner is counted. ``RX_FRAMES``
counts every frame that got a decision.

Truncation
~~~~~~~~~~

An input keeps the first 1,536 bytes of a longer frame and discards the rest. What leaves the
input is a frame of 1,536 bytes that ends in error. A copy that cuts through ends with ``tuser`` set
after the bytes kept, and a copy held until complete is dropped (``DROP_HELD_ERR``).

The frame still ends at the input's own last beat, the one with ``tlast``, and not at the cut. That
beat makes the frame's end-of-frame events: ``RX_TRUNC`` is counted, the pending bits are cleared,
and the frame's policer debit and ``RULE_BYTES`` are taken. No read accepted before that beat
includes the ``RX_TRUNC``, and a test may read it from the bound of `Counter timing`_ after that
beat on.

Every count and charge made at the end uses the length kept, 1,536 bytes, and not the length
received. ``RULE_BYTES`` therefore counts the bytes that left the lookup, and the policer charges
``w = 1,536 + 24``, plus 6 when the frame gains a tag, which is what its outputs carry. A frame cut by
an input buffer overrun is treated the same way with the bytes kept before the cut.

Express latency bound
---------------------

Each output serves its express queue as a latency-rate server, so an express frame's latency
(first byte in to first byte out) is bounded per flow. A flow ``i`` is the frames of one policed
express rule that reach one output. Every rate is in wire bytes per cycle (line rate 0.375), and
``sigma_i``, ``rho_i``, ``C_i``, ``n_i`` and ``P`` are those of `Policers`_.

Work of one frame
~~~~~~~~~~~~~~~~~

An express frame can take fewer wire bytes at its output than its policer charge ``w``, because
the express queue keeps no more of a frame than the pages reserved for one maximum express frame
(see `Egress queues`_). With ``q`` the pages of one maximum express frame at the present
``MAXF_EXP``, a frame of flow ``i`` takes at most

``M_i = min(1,536, 64*q - 4) + 24``, plus 6 when the flow's frames gain a tag at that output,

wire bytes there. For example, ``MAXF_EXP`` at 60 gives ``q`` = 1 and ``M_i`` = 84 for frames that
gain no tag, and the reset value of 1,536 gives ``q`` = 25 and ``M_i`` = 1,560 or 1,566.

Frames from one ring port or the interlink reach their policer checks no faster than their own wire
time at line rate, ``L + 24`` byte times for a frame of stream length ``L``. One input therefore
brings the output at most ``r_i`` wire bytes per cycle, plus one frame:

``r_i = 0.375 * (max(L_i, 60) + 24 + e_i) / (L_i + 24)``

where ``L_i`` is the shortest stream length among the flow's frames (24 when nothing limits it) and
``e_i`` is 6 when they gain a tag at that output, or 0. Frames of 60 bytes or more that gain no tag
give ``r_i`` = 0.375.

Arrival curve at the output
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The wire bytes that flow ``i`` brings to the output in any ``t`` cycles are at most ``E_i(t)``, the
smallest of these three lines:

* ``s_i + rho_i*t`` from the committed bucket, with ``s_i = sigma_i + 32*rho_i + n_i*M_i +
  rho_i*J_i``;
* ``b_i + C_i*t`` from the peak bucket, with ``b_i = P + 32*C_i + n_i*M_i + C_i*J_i``;
* ``n_i*(M_i + r_i*(t + J_i))`` from the inputs. A flow that takes frames from the host input
  leaves this line out, because the host is not held to line rate.

The first two lines are the arrival curve of `Policers`_ with ``M_i`` in place of 1,566 bytes for
the frame that each input has passed and not yet debited, since that frame takes no more than
``M_i`` at the output. The third line keeps a flow's own burst from counting as if it arrived at
once, because it arrives at line rate and is served at nearly that rate.

Bound
~~~~~

.. list-table::
   :header-rows: 1

   * - Term
     - Value
   * - ``theta_in``
     - 96 cycles, plus 4,176 cycles (one 1,566-byte frame at line rate) when the flow's frames are
       held until complete
   * - ``v``
     - 3 cycles of crossbar slot wait
   * - ``J_i``
     - 0, or 4,176 cycles when the flow's frames are held until complete, because such a frame
       reaches the queue up to one frame time after its policer check
   * - ``g_i``
     - 0.375 less the sum of ``rho_j`` of the other express flows to that output
   * - ``theta_out,i``
     - (1,566 + the sum of ``s_j`` of the other express flows to that output) / ``g_i``, plus 3
       cycles of editor latency
   * - ``H_i``
     - the largest horizontal distance between ``E_i(t)`` and ``g_i*t``, that is the largest value
       of ``E_i(t) / g_i - t`` at ``t`` = 0 and at every ``t`` of 0 or more where two of the three
       lines meet
   * - ``D_i``
     - ``theta_in + theta_out,i + v + H_i``

The 1,566 bytes in ``theta_out,i`` are one maximum normal frame, which an express frame may find
just started, because the output does not preempt it. The others' bursts ``s_j`` and the others'
rates, taken out of ``g_i``, are what the output may serve ahead of flow ``i``.

A frame sent again after a prediction mismatch (see `Egress editing`_) takes its output twice, once
cut and once whole, with no choice in between. At a ring output that takes interlink frames of a
predicted type the bound therefore counts such a frame twice: the maximum normal frame in
``theta_out,i`` is 3,132 bytes, and a flow of such frames has ``M_i`` and ``r_i`` doubled.

For a flow of frames of 60 bytes or more from one ring port that gain no tag, with ``C_i`` at or
above line rate, the third line is the lowest at first and

``H_i = M_i / g_i + (s_i - M_i) / (0.375 - rho_i) * (0.375 / g_i - 1)``.

The bound holds while every flow of an output has ``g_i`` above ``rho_i`` and their backlog fits the
express quota, that is while ``sum_j (s_j + rho_j * D_j)`` in pages (64 bytes, each frame
rounded up to whole pages plus one descriptor word) stays below ``QUOTA_EXP`` less the pages of one
reserved maximum express frame. A conforming express flow in such a set is never dropped.

Latency
-------

Latency is measured from the cycle byte 0 is accepted at an input to the cycle byte 0 is presented
at an output, with the output idle and the frame arriving at line rate. The target is 96 cycles
from ring to ring, interlink to ring (predicted types) and ring to interlink or host. Frames held
until complete (host frames, and interlink frames of an unknown length toward the ring) leave after
their last byte and do not meet it. The measured figures are in the README.

Registers
---------

Byte addresses on ``s_axil``. Address bits 1:0 are ignored. Every register is 32 bits wide and
unused bits read 0. A write accepted in cycle ``c`` is seen from cycle ``c + 2``, so ``irq`` rises
in cycle ``c + 3`` after an ``IRQ_ENABLE`` write. A read accepted in cycle ``c`` is sampled in cycle
``c + 1``. A counter or status bit shows an event two cycles after it happens. A read answers two
cycles after it is accepted, except a read of a ``COUNTER``, ``RULE_FRAMES``, ``RULE_BYTES`` or
``RULE_POLICED`` register other than an unused counter index, which answers three or four cycles
after it is accepted, with its value sampled as for any other read. ``wstrb`` is
honoured per byte. An unmapped address, or a write to a read-only register, answers SLVERR and
changes nothing (a read of an unmapped address returns 0).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x43525342
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00020000
     - register map version
   * - 0x008
     - ``STATUS``
     - RO
     - 0x2
     - bit 0 ``init_done``, bit 1 ``reboot_active`` (the reboot interval runs from reset)
   * - 0x00C
     - ``MODE``
     - RW
     - 0x3
     - bit 0 ``ring_on``, bit 1 ``redbox_on``
   * - 0x010
     - ``MAC_LO``
     - RW
     - 0
     - own MAC bytes 2 to 5, byte 2 in bits 31:24
   * - 0x014
     - ``MAC_HI``
     - RW
     - 0
     - own MAC bytes 0 and 1, byte 0 in bits 15:8
   * - 0x018
     - ``NET_ID``
     - RW
     - 0
     - bits 2:0, NetId of inserted tags and of the path check
   * - 0x01C
     - ``SUP_DA``
     - RW
     - 0
     - bits 7:0, last byte of the supervision DA
   * - 0x020
     - ``TICK``
     - RW
     - 333,000
     - bits 31:0, cycles per tick (1 ms at reset). 0 and 1 both tick every cycle. After a write,
       the next tick comes within the new number of cycles.
   * - 0x024
     - ``NODE_FORGET``
     - RW
     - 60,000
     - bits 15:0, node forget time in ticks
   * - 0x028
     - ``HIST_FORGET``
     - RW
     - 400
     - bits 15:0, history entry forget time in ticks
   * - 0x02C
     - ``PROXY_FORGET``
     - RW
     - 60,000
     - bits 15:0, proxy forget time in ticks
   * - 0x030
     - ``REBOOT``
     - RW
     - 500
     - bits 15:0, reboot interval in ticks
   * - 0x034
     - ``SUP_INTERVAL``
     - RW
     - 2,000
     - bits 15:0, supervision interval in ticks
   * - 0x038
     - ``HIST_STASH``
     - RO
     - 0
     - bits 3:0 the history stash entries within their forget time, bits 11:8 the most seen since
       reset. An entry past its forget time is not counted, even before the sweep removes it.
   * - 0x040
     - ``MAXF_EXP``
     - RW
     - 1,536
     - bits 11:0, express maximum frame size in bytes
   * - 0x044
     - ``MAXF_NORM``
     - RW
     - 1,536
     - bits 11:0, normal maximum frame size in bytes
   * - 0x048
     - ``QUOTA_EXP``
     - RW
     - 64
     - bits 8:0, express page quota per output
   * - 0x04C
     - ``QUOTA_NORM``
     - RW
     - 192
     - bits 8:0, normal page quota per output
   * - 0x060
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - interrupt status, write one to clear
   * - 0x064
     - ``IRQ_ENABLE``
     - RW
     - 0
     - interrupt enable, same bits
   * - 0x080 + 4k
     - ``RULE_VALUE[k]``
     - RW
     - 0
     - staged rule value, key bits ``32k + 31`` to ``32k``, k = 0 to 3
   * - 0x090 + 4k
     - ``RULE_MASK[k]``
     - RW
     - 0
     - staged rule mask, same bits, 1 compares the bit
   * - 0x0A0
     - ``RULE_ACTION``
     - RW
     - 0
     - staged rule action (see `Rule action`_)
   * - 0x0A4
     - ``RULE_CMD``
     - RW
     - 0
     - bits 4:0 rule index, bit 8 commit. A write with bit 8 set commits the staged rule to that
       index. A write with bit 8 clear loads the rule at that index into the staging registers.
   * - 0x0A8
     - ``DEFAULT_ACTION``
     - RW
     - 0xF0
     - action of frames that match no rule. ``valid`` and ``police`` are stored and read back but
       have no effect.
   * - 0x0B0
     - ``POL_SIGMA``
     - RW
     - 0
     - bits 19:0, staged committed depth in bytes
   * - 0x0B4
     - ``POL_RHO``
     - RW
     - 0
     - bits 19:0, staged committed rate in 2^-16 byte per cycle
   * - 0x0B8
     - ``POL_PEAK``
     - RW
     - 0
     - bits 19:0, staged peak rate in 2^-16 byte per cycle
   * - 0x0BC
     - ``POL_CMD``
     - RW
     - 0
     - bits 4:0 policer index, bit 8 write. A write with bit 8 set writes the staged values to that
       policer and fills its buckets, or answers SLVERR when ``C`` is at or below ``rho``. A write
       with bit 8 clear loads that policer's values into the staging registers and its levels into
       ``POL_LEVEL_C`` and ``POL_LEVEL_P``.
   * - 0x0C0
     - ``POL_LEVEL_C``
     - RO
     - 0
     - committed level in whole bytes, two's complement, at the last load
   * - 0x0C4
     - ``POL_LEVEL_P``
     - RO
     - 0
     - peak level in whole bytes, two's complement, at the last load
   * - 0x0D0
     - ``TBL_CMD``
     - RW
     - 0
     - bits 1:0 table (0 node, 1 proxy, 2 history), bits 26:16 slot, bit 31 busy (read only). A write
       starts a read of that slot into ``TBL_DATA``. A write while busy answers SLVERR.
   * - 0x0D4 + 4k
     - ``TBL_DATA[k]``
     - RO
     - 0
     - k = 0 to 9, the slot read last (see `Table windows`_)
   * - 0x100 + 4n
     - ``COUNTER[n]``
     - RO
     - 0
     - event counter ``n``, n = 0 to 111, 32 bits, wraps. 0x2C0 to 0x2FC are unmapped.
   * - 0x300 + 16r
     - ``RULE_FRAMES[r]``
     - RO
     - 0
     - frames matched by rule ``r``
   * - 0x304 + 16r
     - ``RULE_BYTES[r]``
     - RO
     - 0
     - bytes of frames matched by rule ``r`` (see `Rule counters`_)
   * - 0x308 + 16r
     - ``RULE_POLICED[r]``
     - RO
     - 0
     - frames dropped by the policer of rule ``r``

Time values are kept as 16-bit tick stamps, so a forget time or interval must be below 65,536
ticks. Every lookup treats an entry past its forget time as absent, whether or not the aging sweep
has removed it yet. History entries keep one more stamp bit, and the history sweep visits every row
at least once in 61,440 cycles with the ring ports at line rate, so a history entry never reads as
live again. Changes to ``MAXF_*`` and ``QUOTA_*`` apply to frames admitted after the write.

A node or proxy entry reads as live again when its age wraps, 65,536 ticks after its last update.
Its sweep removes it, from a way or from the stash, within 24,700 cycles (node table) or 48,400
cycles (proxy table) after the tick at which its age reaches the forget time. The bound holds at
any traffic the inputs can carry, with table window reads, relocation and the proxy walk running
beside it, as long as the forget time is at least 1,024 cycles (``NODE_FORGET`` or
``PROXY_FORGET`` times ``TICK``, with a ``TICK`` of 0 taken as 1). That traffic is ring A, ring B
and the interlink at line rate with frames of 60 bytes or more, supervision frames among them on A
and B, and the host input at up to one byte per cycle with frames of 24 bytes or more. A node entry therefore never reads as live
again while (65,536 - ``NODE_FORGET``) times ``TICK`` is more than 24,700, and a proxy entry while
(65,536 - ``PROXY_FORGET``) times ``TICK`` is more than 48,400. With ``TICK`` at 1,024 cycles or
more, this holds for every forget time from 1 to 65,488 ticks.

Command registers
~~~~~~~~~~~~~~~~~

``RULE_CMD``, ``POL_CMD`` and ``TBL_CMD`` start a command on a write with at least one ``wstrb``
bit set. The command is taken from the register value after the write, so a byte without a strobe
keeps its old field. A write with no strobe starts nothing. A refused write (``POL_CMD`` with ``C``
at or below ``rho``, ``TBL_CMD`` while busy) changes nothing, the command register included.

* A commit (``RULE_CMD``) or policer write (``POL_CMD``) answers two cycles after acceptance, like
  any other write.
* A load (``RULE_CMD`` or ``POL_CMD`` with bit 8 clear) holds its write response until the staging
  registers, and for a policer ``POL_LEVEL_C`` and ``POL_LEVEL_P``, hold the loaded values. They
  are the values the rule or policer held two cycles after acceptance. The response comes four
  cycles after acceptance, and no other write is accepted meanwhile.
* A ``TBL_CMD`` write answers at once, and ``busy`` reads 1 from the write response until
  ``TBL_DATA`` holds the result.

The rule counter window holds three words per rule. Offset ``0x30C + 16r`` is unmapped.

Rule action
~~~~~~~~~~~

``RULE_ACTION`` and ``DEFAULT_ACTION`` share one layout.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - ``valid``, the rule takes part in matching
   * - 7:4
     - egress mask, bit ``4 + e`` for output ``e``
   * - 8
     - express
   * - 9
     - host copy
   * - 10
     - skip duplicate discard
   * - 11
     - drop
   * - 12
     - police

Table windows
~~~~~~~~~~~~~

A write to ``TBL_CMD`` reads one slot of the node, proxy or history table through the lookup
engine, between frame ops, and sets ``busy`` until ``TBL_DATA`` holds the result. Busy clears within
200 cycles after the init walk, whatever the traffic, and a read during the walk waits for its end.
Slot ``s`` below ``4 * rows`` is row ``s mod rows`` of way ``s / rows`` (rows are 128 for the node
table and 256 for the others). Slots ``4 * rows`` to ``4 * rows + 7`` are the stash entries. A slot past
the end reads as empty. The result is the entry at one moment between the write and the end of
busy, and words not listed read 0. Ages are ``now - last seen`` in ticks, modulo 65,536.

.. list-table::
   :header-rows: 1

   * - Word
     - Node table
     - Proxy table
     - History table
   * - 0
     - bit 0 valid, bit 1 learned from supervision, bit 2 seen on A, bit 3 seen on B, bit 4 RedBox
       MAC present
     - bit 0 valid, bit 1 provisional
     - bit 0 valid
   * - 1
     - MAC bytes 2 to 5, as ``MAC_LO``
     - MAC bytes 2 to 5
     - MAC bytes 2 to 5
   * - 2
     - MAC bytes 0 and 1, as ``MAC_HI``
     - MAC bytes 0 and 1
     - MAC bytes 0 and 1
   * - 3
     - bits 15:0 age on A, bits 31:16 age on B
     - bits 15:0 age
     - bits 15:0 window base, bits 31:16 age
   * - 4
     - bits 15:0 frames on A, bits 31:16 frames on B (16 bits each, wrapping)
     - bits 15:0 sequence counter
     - forward bitmap bits 31:0
   * - 5
     - RedBox MAC bytes 2 to 5
     -
     - forward bitmap bits 63:32
   * - 6
     - RedBox MAC bytes 0 and 1
     -
     - interlink bitmap bits 31:0
   * - 7
     -
     -
     - interlink bitmap bits 63:32
   * - 8
     -
     -
     - host bitmap bits 31:0
   * - 9
     -
     -
     - host bitmap bits 63:32

An entry past its forget time that the sweep has not removed reads valid, with its age. An empty
slot reads 0 in every word.

Firmware calls
~~~~~~~~~~~~~~

Each call of the firmware is a short register sequence.

.. list-table::
   :header-rows: 1

   * - Call
     - Sequence
   * - ``rule_write(r, value, mask, action)``
     - write ``RULE_VALUE[0..3]``, ``RULE_MASK[0..3]``, ``RULE_ACTION``, then ``RULE_CMD`` with
       index ``r`` and bit 8
   * - ``police_set(r, sigma, rho, peak)``
     - write ``POL_SIGMA``, ``POL_RHO``, ``POL_PEAK``, then ``POL_CMD`` with index ``r`` and bit 8;
       SLVERR means refused
   * - ``forget_set(node_ticks, history_ticks)``
     - write ``NODE_FORGET`` and ``HIST_FORGET``
   * - ``node_read(s)``
     - write ``TBL_CMD`` with table 0 and slot ``s``, read it until ``busy`` is clear, then read
       ``TBL_DATA[0..6]``
   * - ``mode_set(ring_on, redbox_on)``
     - write ``MODE``

Counters
~~~~~~~~

Counter ``n`` counts one event. Input port ``p`` has counters ``16p`` to ``16p + 15``, output port ``e``
has ``64 + 8e`` to ``64 + 8e + 7``, and the global counters start at 96. Indices not listed read 0.

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Counts
   * - 16p + 0
     - ``RX_FRAMES``
     - frames that got a decision
   * - 16p + 1
     - ``RX_BAD_FCS``
     - frames ending with a bad FCS
   * - 16p + 2
     - ``RX_SIZE_ERR``
     - tagged ring frames with a wrong LSDU size
   * - 16p + 3
     - ``RX_RUNT``
     - frames shorter than 24 bytes
   * - 16p + 4
     - ``RX_TRUNC``
     - truncated frames, and the discarded first frame after reset
   * - 16p + 5
     - ``RX_BAD_PATH``
     - tagged ring frames with a foreign NetId
   * - 16p + 6
     - ``RX_UNTAGGED``
     - ring frames without an HSR tag
   * - 16p + 7
     - ``CLS_DROP``
     - frames dropped by a rule's drop action or its policer
   * - 16p + 8
     - ``RX_OWN``
     - frames removed as our own or a proxy's
   * - 16p + 9, 10, 11
     - ``DUP_FWD``, ``DUP_INTER``, ``DUP_HOST``
     - directions found duplicate
   * - 16p + 12
     - ``MODE_DROP``
     - frames dropped by the mode
   * - 16p + 13
     - ``SA_DROP``
     - host frames with a foreign SA, interlink frames whose SA cannot be learned
   * - 16p + 14
     - ``LOCAL_DROP``
     - interlink frames to a proxy
   * - 16p + 15
     - ``REBOOT_DROP``
     - frames kept off the ring with no output left
   * - 64 + 8e + 0
     - ``TX_FRAMES``
     - frames sent
   * - 64 + 8e + 1
     - ``TX_ERR``
     - frames sent with ``tuser`` set
   * - 64 + 8e + 2
     - ``DROP_EXPRESS``
     - express frames not admitted
   * - 64 + 8e + 3
     - ``DROP_NORMAL``
     - normal frames not admitted
   * - 64 + 8e + 4
     - ``DROP_HELD_ERR``
     - complete frames dropped for an error
   * - 64 + 8e + 5
     - ``PRED_MISMATCH``
     - cut-through frames whose length disagreed with the prediction
   * - 96
     - ``BEHIND``
     - frames behind the history window
   * - 97
     - ``TWIN_LOSS``
     - pending-twin losses
   * - 98
     - ``STASH_OVF``
     - history stash overwrites
   * - 99
     - ``NODE_REFUSED``
     - new nodes refused
   * - 100
     - ``PROXY_REFUSED``
     - new proxies refused
   * - 101
     - ``NO_TARGET``
     - frames left with no output by the fixed rules or the egress mask
   * - 102
     - ``SUP_TX``
     - supervision frames built
   * - 103
     - ``SUP_RX``
     - supervision ops made from received frames

Counter timing
~~~~~~~~~~~~~~

Every counter event belongs to a handshake at a port, given in the table below. A read accepted
the number of cycles given or more after that handshake includes the event, and a read accepted
before the handshake never does. A read accepted in between may or may not include it. The bounds
are upper bounds only. An interrupt status bit is set by the same events as its counters and
follows the same bounds.

.. list-table::
   :header-rows: 1

   * - Counters
     - Handshake
     - Cycles
   * - ``RX_FRAMES``, ``RX_BAD_PATH``, ``RX_UNTAGGED``, ``CLS_DROP``, ``RX_OWN``, ``DUP_FWD``,
       ``DUP_INTER``, ``DUP_HOST``, ``MODE_DROP``, ``SA_DROP``, ``LOCAL_DROP``, ``REBOOT_DROP``,
       ``BEHIND``, ``NO_TARGET``, ``PROXY_REFUSED``, ``RULE_FRAMES``, ``RULE_POLICED``, and
       ``RX_TRUNC`` of a header that finds the op queue full
     - byte 23 of the frame accepted at its input
     - 64
   * - ``DROP_EXPRESS``, ``DROP_NORMAL``
     - byte 23 of the frame accepted at its input
     - 64
   * - ``RX_BAD_FCS``, ``RX_SIZE_ERR``, ``RX_RUNT``, ``RX_TRUNC`` (truncation, and the first frame
       after reset on A, B and the interlink), ``TWIN_LOSS``, ``STASH_OVF``, ``NODE_REFUSED`` of a
       data frame, ``RULE_BYTES``
     - last beat of the frame accepted at its input
     - 96
   * - ``SUP_RX``, ``NODE_REFUSED`` of a supervision op
     - last beat of the supervision frame accepted at A or B
     - 256
   * - ``TX_FRAMES``, ``TX_ERR``, ``PRED_MISMATCH``
     - last beat of the frame accepted at that output
     - 4

``TWIN_LOSS`` belongs to the frame whose end clears the bits a twin relied on, and ``STASH_OVF`` to
the frame whose commit inserts the new source. A frame truncated at 1,536 bytes has its last beat
where the input sees ``tlast`` (see `Truncation`_).

Three counters have no bound of their own:

* ``RX_TRUNC`` of the first frame after reset on the host input is counted when
  ``s_host_tready`` first rises (see `Clock and reset`_), and every read accepted 8 cycles or more
  after that rise includes it.
* ``DROP_HELD_ERR`` counts a frame when its output comes to it in its queue, which can take any
  time while the output sends other frames. It is never counted before the frame's last beat at
  its input, for a truncated frame before the beat of its byte 1,535, or for a frame longer than
  its class's maximum before the beat of the last byte its reserved pages keep. It is in every read
  accepted after the output has spent 256 consecutive cycles between frames (no frame started and
  not yet ended), when those cycles begin 96 cycles or more after the frame's last beat, or after
  that last kept byte for a frame longer than its class's maximum. The time
  from the cut copy of a frame longer than its prediction to the end of its whole copy counts as
  inside a frame.
* ``SUP_TX`` counts a frame when it is built, before any of it enters the host input, so every
  read accepted after the frame's first beat on A or B includes it. At most one frame has been
  built and not yet wholly entered the host input.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``TWIN_LOSS``
     - a pending-twin loss
   * - 1
     - ``STASH_OVF``
     - a history stash overwrite
   * - 2
     - ``NODE_REFUSED``
     - a refused node
   * - 3
     - ``PROXY_REFUSED``
     - a refused proxy
   * - 4
     - ``QUEUE_DROP``
     - any ``DROP_EXPRESS`` or ``DROP_NORMAL``
   * - 5
     - ``RX_ERROR``
     - any ``RX_BAD_FCS``, ``RX_SIZE_ERR`` or ``RX_TRUNC``
   * - 6
     - ``INIT_DONE``
     - the end of the init walk
   * - 7
     - ``SA_DROP``
     - any ``SA_DROP``
   * - 8
     - ``POLICER_DROP``
     - any policer drop
   * - 9
     - ``PRED_MISMATCH``
     - any ``PRED_MISMATCH``
   * - 10
     - ``BEHIND``
     - any ``BEHIND``

``irq`` is registered and is high one cycle after ``IRQ_STATUS & IRQ_ENABLE`` becomes non-zero.

Requests that meet
------------------

* A read and a write of the same register accepted in the same cycle: the read returns the old
  value.
* An event and a write-one-to-clear of its status bit in the same cycle: the bit stays set.
* A counter read and an event of that counter in the same cycle: the read may or may not include
  it. Every event is counted exactly once.
* Header and end-of-frame decisions act on the tables in issue order. Ops from one port issue in
  the order they were raised, so a frame's end always acts after its header and before the next
  frame's header from that port.
* Two frames from different inputs that reach one output in the same class at about the same time
  leave in either order. Admission is decided in the order their first words reach the output.
* A mode write and a header decision: see `Mode`_. A rule commit and a header decision follow the
  same rule.
* A policer write and a frame of its rule: frames whose byte 23 arrives after the write response
  see the new values and full buckets. A frame whose byte 23 arrived before the write response may
  be checked against the old or the new buckets, and a frame passed earlier debits the new buckets
  at its end.
* A table window read and an update of that slot: the read returns the entry before or after the
  update, never a mix.
* A read of a staging register accepted while a load command is pending: the read returns the value
  before or after the load.
* A supervision op and a data frame's end for the same node: both take effect, in issue order.
