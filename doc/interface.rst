Barometer-PTR interface specification
=====================================

Barometer-PTR is a pre-trade risk gate placed between a trading engine and an
order-entry TCP engine. Order messages enter on one AXI4-Stream port, are
checked against instrument, account and position state, and leave on another
AXI4-Stream port either unchanged, with rejected quote entries neutralized, or
not at all. A reject notice goes back to the trading engine for every message
with a rejection. Execution reports from the exchange side update positions and
exposure. The host configures the gate over AXI4-Lite and reads an audit ring
that the gate writes over an AXI4 master.

This document specifies what is seen at the ports and registers. It is written
so that the block can be verified without reading the RTL. Where the RTL and
this document disagree, this document decides which one is fixed.

Builds
------

One parameter set is chosen at build time.

================================ ========= =========
parameter                        small     large
================================ ========= =========
stream width (``DataWidth``)     128 bits  512 bits
check lanes (``LaneCount``)      1         4
sessions                         2         8
accounts                         64        1,024
instruments                      4,096     16,384
quote slots (4-way)              8,192     65,536
open orders (4-way)              2,048     16,384
egress buffer                    16 KiB    16 KiB
egress buffer beats              1,024     256
================================ ========= =========

Clock, reset and initialization
-------------------------------

The block has one clock, ``clk_i``, with a target of 320 MHz, and one reset
domain. ``rst_ni`` is active low. Its assertion takes effect asynchronously and
its release is synchronized, so the internal reset ends at the second rising
edge of ``clk_i`` after ``rst_ni`` rises. Since there is only one domain, a
reset always resets the whole block.

While the internal reset is asserted every output valid (``egr_tvalid_o``,
``ntc_tvalid_o``, ``aud_awvalid_o``, ``aud_wvalid_o``, ``csr_bvalid_o``,
``csr_rvalid_o``) is low and every ready (``ing_tready_o``, ``rpt_tready_o``, ``md_tready_o``,
``csr_awready_o``, ``csr_wready_o``, ``csr_arready_o``) is low. Reset returns
every register to the reset value in the register map, clears every session's
sequence state, every kill and every counter, and empties the update queue.

After the internal reset ends, an init engine clears every table row
(instruments, accounts, quote slots, open orders and buckets). The market-data
table is swept on its own, as Market-data reference prices describes. ``STATUS.init_done``
rises when it has finished, at most 20,000 cycles after the internal reset ends
in the large build and 5,000 in the small build. Until then ``ing_tready_o``
and ``rpt_tready_o`` stay low. The register file answers from the first edge
after the internal reset ends, so an AXI4-Lite request presented in the first
cycle after ``rst_ni`` rises is held by the master, as AXI requires, and is
accepted when the ready rises. A commit accepted during init is queued and is
applied only after init completes, so the init engine never clears a row that
an update has written.

Ports
-----

All ports are synchronous to ``clk_i`` except ``rst_ni`` and ``kill_i``.

===================== ====== ================= ===============================================
port                  dir    width             meaning
===================== ====== ================= ===============================================
clk_i                 in     1                 clock
rst_ni                in     1                 asynchronous reset, active low
ing_tvalid_i          in     1                 order ingress, AXI4-Stream slave
ing_tready_o          out    1
ing_tdata_i           in     DataWidth
ing_tkeep_i           in     DataWidth/8
ing_tlast_i           in     1
egr_tvalid_o          out    1                 order egress, AXI4-Stream master
egr_tready_i          in     1
egr_tdata_o           out    DataWidth
egr_tkeep_o           out    DataWidth/8
egr_tlast_o           out    1
egr_tuser_o           out    1                 abort flag, only with ``egr_tlast_o``
rpt_tvalid_i          in     1                 execution reports, AXI4-Stream slave
rpt_tready_o          out    1
rpt_tdata_i           in     DataWidth
rpt_tkeep_i           in     DataWidth/8
rpt_tlast_i           in     1
ntc_tvalid_o          out    1                 reject notices, AXI4-Stream master
ntc_tready_i          in     1
ntc_tdata_o           out    DataWidth
ntc_tkeep_o           out    DataWidth/8
ntc_tlast_o           out    1
csr_aw*, csr_w*,      both   12-bit address,   configuration, AXI4-Lite slave, 32-bit data
csr_b*, csr_ar*,             32-bit data
csr_r*
aud_aw*, aud_w*,      both   64-bit address,   audit records, AXI4 write master, 128-bit data
aud_b*                       128-bit data
md_tvalid_i           in     1                 market-data records, AXI4-Stream slave
md_tready_o           out    1
md_tdata_i            in     64
tod_ns_i              in     64                time of day in nanoseconds
kill_i                in     1                 kill pin, asynchronous, active high
===================== ====== ================= ===============================================

The AXI4-Lite port uses ``awaddr``, ``awprot``, ``wdata``, ``wstrb``,
``bresp``, ``araddr``, ``arprot``, ``rdata`` and ``rresp``. Protection bits are
ignored and every write must have all four strobes set. The audit master uses
``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``,
``wdata``, ``wstrb``, ``wlast`` and ``bresp``, and has no read channels.

Messages
--------

Messages are little-endian and start on a beat boundary. A beat is cut into
16-byte lanes, lane 0 holding bytes 0 to 15. Position 0 of a message is its
header and position ``j + 1`` is its entry ``j``. Position ``p`` travels in beat
``p / LaneCount``, lane ``p mod LaneCount``. So in the large build the first
beat carries the header and entries 0 to 2, and a 256-entry mass quote takes 65
beats. In the small build every position has a beat of its own.

Every beat but the last has ``tkeep`` all ones. The last beat has ``tkeep`` set
for the lanes it uses, from lane 0 up, and clear above them. ``tlast`` is set on
the beat that carries the last position.

Header, 16 bytes:

====== ===== ============ ===================================================
offset bytes field        meaning
====== ===== ============ ===================================================
0      1     type         1 new order, 2 cancel, 3 replace, 4 mass quote,
                          5 mass cancel
1      1     session      0 to sessions − 1
2      2     count        entry count
4      4     sequence     per-session sequence number
8      2     account      0 to accounts − 1
10     2     flags        bit 15 marks a message injected by the gate.
                          Every flag bit of an ingress message, bit 15
                          included, is passed through, and such a message
                          is handled like any other.
12     4     client id    client order id (orders), free otherwise
====== ===== ============ ===================================================

Quote entry, 16 bytes:

====== ===== ============ ===================================================
offset bytes field        meaning
====== ===== ============ ===================================================
0      4     instrument   instrument id
4      4     bid price    signed, in minimum increments
8      4     ask price    signed, in minimum increments
12     2     bid qty      unsigned, 0 when the side is absent
14     2     ask qty      unsigned, 0 when the side is absent
====== ===== ============ ===================================================

Order entry, 16 bytes, carried by new order and replace:

====== ===== ============ ===================================================
offset bytes field        meaning
====== ===== ============ ===================================================
0      4     instrument   instrument id
4      4     price        signed, in minimum increments
8      2     quantity     unsigned
10     1     side         0 buy, 1 sell, any other value fails SIDE
11     1     flags        passed through
12     4     reserved     passed through
====== ===== ============ ===================================================

The entry count must be 1 for new order and replace, 0 for cancel and mass
cancel, and 1 to 256 for mass quote. A cancel names the order to cancel by the
header's client id. A replace changes the price and quantity of the open order
with the header's client id. A mass cancel asks the exchange to cancel every
quote of the header's account in its session.

A side of a quote is present when its quantity is not zero. An order is treated
as a quote with one side, buy as bid and sell as ask, which is present when its
quantity is not zero.

Message checks
--------------

Message-level checks are made on the header. The first failing check, in the
order of this table, gives the message its reason.

====== ============ ============================================================
code   name         condition
====== ============ ============================================================
0x01   TYPE         type is not 1 to 5
0x02   LENGTH       count not allowed for the type, or a framing error
0x03   SESSION      session not below the session count, or not enabled
0x04   SEQUENCE     sequence gap or duplicate
0x05   ACCOUNT      account not below the account count, or not configured
0x06   KILL         message in the scope of an active kill
0x07   THROTTLE     not enough tokens in a session or account bucket
0x08   FENCE        account fenced after a dropped reject-mode message
0x09   DUPLICATE    new order whose client id is already open
0x0a   UNKNOWN_ID   cancel or replace whose client id is not open, or replace
                    whose instrument or side differs from the open order's
0x0b   ENTRY        reject-message mode, an entry was rejected
====== ============ ============================================================

A reason found at the header stays the message's reason, so a framing error
found on a later beat of a message already rejected at its header changes
nothing but the end of the message.

A framing error is a ``tlast`` on a beat other than the one that carries the
last position (short), no ``tlast`` on that beat (long), or a ``tkeep`` that
breaks the rule above. After a framing error, or a type or count error, the
framer discards beats up to and including the next ``tlast``.

Each session keeps an expected sequence number, which is unknown after reset
and after a write of ``SEQ_RESYNC``. Every message with a valid type whose
session is enabled updates it, whatever else happens to the message:

* When the expected number is unknown, the message passes the check and the
  expected number becomes its sequence plus one.
* When the sequence equals the expected number, it passes and the expected
  number goes up by one.
* When the sequence is ahead (its difference from the expected number, taken
  as a signed 32-bit value, is positive), the message is rejected with
  SEQUENCE and the expected number becomes its sequence plus one. So a gap
  costs one message and the gate then follows the sender.
* When the sequence is behind, the message is rejected with SEQUENCE and the
  expected number does not change.

Entry checks
------------

Each quote entry and order entry is checked by a lane. The first failing check,
in the order of this table, gives the entry its reason. Checks on a side apply
only to a present side.

====== ============ ============================================================
code   name         condition
====== ============ ============================================================
0x10   INSTRUMENT   instrument not below the instrument count, or not configured
0x11   RESTRICTED   instrument restricted
0x1c   SIDE         order entry whose side byte is neither 0 nor 1
0x12   CROSSED      both sides present and bid price above ask price
0x13   LOCKED       both sides present, bid price equal to ask price and
                    ``CONTROL.reject_locked`` set
0x14   QUANTITY     a side's quantity above the instrument's maximum quantity
0x1d   REFERENCE    collar-source bit set and the market-data word not fresh
                    (see Market-data reference prices)
0x15   COLLAR       a side's \|price − reference\| above the band
0x16   TICK         a side's price not aligned to its tick
0x17   NOTIONAL     a side's notional above the instrument's maximum notional
0x18   CAPACITY     the entry needs a quote slot and the slot's set is full
0x19   LONG         worst-case long above the account's long limit
0x1a   SHORT        worst-case short above the account's short limit
0x1b   GROSS        account exposure would exceed the gross limit
====== ============ ============================================================

SIDE applies to the order entries of new orders only. A replace compares its
side byte with the open order's side, which is always 0 or 1, so a replace
with any other side byte is rejected with UNKNOWN_ID at message level. A new
order that fails SIDE is dropped whole like any single order whose entry is
rejected, and it writes no slot. For Free slots (see Exposure) it still
touches or creates its slot, as an order rejected for its quantity does,
because the key of a slot does not depend on the side. The lanes, the slot path
and the open-order table never read a side from any byte but a valid one.

The collar is inclusive: a price exactly ``band`` away from the reference
passes. The difference is taken without overflow.

Tick sizes are powers of two. The instrument's tick class selects one of four
classes, each with a threshold and two shifts. A price whose magnitude is below
the threshold must be a multiple of ``2^low_shift``, and a price whose
magnitude is at or above it a multiple of ``2^high_shift``. For example, class
0 with threshold 300, low shift 0 and high shift 1 allows any price below 300
and only even prices from 300 up.

Market-data reference prices
----------------------------

A market-data handler beside the gate streams reference prices into the
market-data port. Each instrument chooses, by the collar-source bit of its
instrument update, whether its collar is measured from the host's reference
price or from the market-data price. The gate keeps one word per instrument:
the price, a valid bit and the stamp of the record that wrote it.

The port carries one record per beat on ``md_tdata_i``, with no ``tkeep`` and
no ``tlast``:

====== ===== ============ ===========================================================
offset bytes field        meaning
====== ===== ============ ===========================================================
0      3     instrument   instrument id
3      1     flags        [0] clear, the other bits are ignored
4      4     price        reference price, signed, in minimum increments as in quote
                          entries
====== ===== ============ ===========================================================

A record whose instrument is not below the instrument count is dropped and
counted in ``MD_DROPS``. Every other record is taken and counted in
``MD_RECORDS``. A taken record replaces its instrument's word: the word
becomes valid with the record's price, or invalid when the clear flag is set,
and its stamp is the age counter at the edge that accepted the record.

``md_tready_o`` is low only while the internal reset is asserted and while the
table is swept. Nothing else lowers it, so market data never waits on orders,
reports or the host, and the order ingress never waits on market data.

Age
~~~

Ages are counted on the gate's clock, not on ``tod_ns_i``, so a step of the
time input never changes an age. The age counter ``C`` counts units of 16,384
cycles (51.2 µs at 320 MHz). It is 0 at edge ``e + 1`` after a clear applied at
edge ``e`` (see Sweeps), rises by one at every edge ``e + 1 + 16,384·k``
(``k`` = 1, 2, ...) and stops at ``2^31 − 1``, which it reaches about 30.5 hours
after the last clear. While the counter is saturated every price counts as
stale, so a table that the host forgets to clear fails safe. A record accepted
at edge ``m`` is stamped with ``C(m)``, and its age for a beat accepted at edge
``t`` is ``C(t)`` minus its stamp, which is never negative.

The unit and the saturation value are parameters of ``ptr_top``
(``MdUnitLog2`` = 14 and ``MdStampLimit`` = ``2^31 − 1``). Every build uses
these values. The testbench also builds the small build with a short counter
(a unit of 16 cycles, saturation at 63) to reach saturation in a test.

Check
~~~~~

An entry of a beat accepted at edge ``t`` sees its instrument's word as the
records accepted at or before edge ``t − 1`` left it, less those that a clear
applied at or before edge ``t`` erased. It never sees a record accepted at
``t`` or later. Records are not held back to message boundaries, because they
are market state rather than host configuration, so two entries of one
message on one instrument can be judged against different prices.

The word is fresh for that entry when it is valid, ``C(t)`` is below the
saturation value and the age is at most the maximum age. For an instrument
whose collar-source bit is set, the collar of Entry checks is measured from the
word's price when the word is fresh. When it is not, every present side fails
with REFERENCE. The check is made only on present sides, like the collar, so an
entry with both quantities 0 (the pull of a quote on a stale instrument) is
never rejected with REFERENCE. Single orders and replaces follow the same
rule. For an instrument whose bit is clear the word plays no part in the
verdict.

For example, with a maximum age of 2, a record for instrument 7 accepted at
edge 1,000 when ``C`` is 40 is seen by entries of beats accepted from edge
1,001. It is fresh for every such beat while ``C(t)`` is 42 or less, and an
entry with a present side is rejected with REFERENCE once ``C(t)`` reaches 43.
A record for instrument 7 accepted at edge 1,500 is not seen by a beat accepted
at edge 1,500, and is seen by one accepted at edge 1,501.

The maximum age is a queued update (kind 4, staged word 0 bits [30:0], 0 after
reset). Like every update it applies at its marker, to every entry of the
message whose first beat is accepted at the marker edge and of every later
message, and to no entry of an earlier message.

Sweeps
~~~~~~

A sweep writes every word invalid in 128 cycles. The host clears the whole
table with a queued update (kind 5, the staged index and data are ignored). A
clear applied at edge ``e`` erases every record accepted at or before edge
``e + 1``. ``md_tready_o`` is low in the cycles that end at edges ``e + 2`` to
``e + 129`` and high again from the cycle that ends at edge ``e + 130``. The
clear counts in ``MD_CLEARS`` at edge ``e + 1`` and restarts the age counter,
as Age says. Since the clear is applied at a marker, the entries of every
message whose first beat is accepted at or after ``e`` see every word invalid
until new records arrive, and no entry of an earlier message sees the clear.
A clear applied during the sweep of another starts the sweep again, so
``md_tready_o`` stays low until edge ``e + 129`` of the later clear.

Reset acts as a clear applied at edge ``r − 1``, where ``r`` is the edge at
which the internal reset ends. The table is swept, ``md_tready_o`` is high from
the cycle that ends at edge ``r + 129``, and ``C(r)`` is 0. The maximum age
returns to 0 and the counters to 0. The market-data port does not wait for
``STATUS.init_done``, so records taken before init has finished are kept and
seen by the first messages. A clear committed during init is held with every
other commit until init completes, so it never overlaps the reset sweep.

Peek
~~~~

A peek reads one instrument's word as the lanes would see it. A write of
``MD_PEEK_START`` with its W handshake at edge ``w`` sets
``MD_PEEK_STATUS.busy`` at ``w``. The peek reads lane 0's copy in the cycle
that ends at edge ``x``, the first edge at or after ``w + 2`` at which lane 0
reads nothing. Lane 0 reads in the cycle that ends at edge ``n`` when the beat
accepted at edge ``n − 1`` carries in lane 0 an entry position that the framer
did not discard, with an instrument id below the instrument count, the same
rule as the instrument table's reads in Updates. At edge ``x + 2`` the block
loads the ``MD_PEEK_*`` results and clears busy. A write of ``MD_PEEK_START``
at or before the edge at which busy clears is ignored and changes nothing.

The result is the word that an entry of a beat accepted at edge ``x − 1``
would see for instrument ``MD_PEEK_INSTRUMENT`` (its value at edge ``w``), so
it follows the same visibility and sweep rules: ``MD_PEEK_STATUS.valid``, the
price in ``MD_PEEK_PRICE`` and ``C(x − 1)`` minus the stamp in
``MD_PEEK_AGE``. ``MD_PEEK_STATUS.saturated`` is set when ``C(x − 1)`` is the
saturation value. When the word is invalid, or the instrument is not below the
instrument count, valid is clear and the price and age read 0. Lane 0 reads
nothing in the header beat of every message (the header takes lane 0 in the
large build and a beat of its own in the small build) and in every cycle
without an ingress beat, so busy clears within one message length of the
write. For example, a peek started at edge 100 with the ingress idle reads at
edge 102, shows the records accepted up to edge 100, and reads busy clear from
edge 105.

Exposure
--------

A side's notional is ``|price| × quantity × multiplier`` as an unsigned 64-bit
value, and an entry's notional is the sum over its present sides. The multiplier
is the instrument's when the entry is judged.

A quote slot is keyed by account and instrument. Its set is the low ``W`` bits
of the instrument id XOR the account id with its bits reversed into the top of
those ``W`` bits (account bit ``i`` goes to set bit ``W − 1 − i``), where ``W``
is 11 in the small build and 14 in the large build. Each set holds 4 slots, so
a fifth key in a set is rejected with CAPACITY (an entry whose key has no slot
needs one, also with both quantities zero, and CAPACITY comes before LONG,
SHORT and GROSS), and the low bits of the set (2
small, 4 large) choose its bank. A slot that is empty (both live quantities,
both open quantities and the position zero, and its version closed) counts as
free for a new key, by the rule in Free slots below. It holds the live quote (both
prices, both quantities, the multiplier used, its notional and its version),
the position (signed, long positive), and the quantities and notional of the
account's open single orders on that instrument. Slot exposure is the quote
notional plus the open-order notional. Account exposure is the sum of its slot
exposures, and headroom is the gross limit minus account exposure.

Entries are judged one by one in message order. For a quote entry, let ``old``
be the slot's quote notional at that point and ``new`` the entry's notional.

* Worst-case long is position plus open buy quantity plus the new bid
  quantity. It is checked when the bid is present.
* Worst-case short is minus the position plus open sell quantity plus the new
  ask quantity. It is checked when the ask is present.
* The gross check passes when ``headroom − (new − old) ≥ 0``.

An accepted entry replaces the slot's quote with the entry, sets the quote
notional to ``new`` and lowers headroom by ``new − old``. In neutralize mode a
rejected entry replaces the slot's quote with the entry's prices and zero
quantities, because that is what the exchange receives, and raises headroom by
``old``. An entry rejected with INSTRUMENT or CAPACITY, or rejected in
neutralize mode while its key has no slot yet, changes no slot of its own key
(see Free slots for a way taken from another key's empty slot). Every quote written to a slot takes the version
``{sequence[23:0], entry index[7:0]}`` of the message that wrote it, which the
exchange can derive from the same message.

A new order is judged like one quote entry on its slot, except that the slot's
live quote stays and the order adds to the open quantities. Worst-case long for
a buy order is position plus open buys plus the live bid quantity plus the
order quantity, and the gross check uses ``new`` with ``old`` zero. A replace
is judged with the order it replaces taken out, so that order's open quantity
no longer counts in the worst case of its side and its notional is ``old``.
When it is accepted, the slot's open quantity of that side changes by the new
quantity minus the old one.

A replace must keep the instrument and side of the order it replaces. One that
names another instrument or side is rejected with UNKNOWN_ID, as if no order
with its client id were open on that instrument and side, because the old
order's quantity would otherwise have to leave another slot. For example, with
a buy of 30 open on instrument 7 and no quote, a replace to a buy of 50 on
instrument 7 has a worst-case long of position plus open buys minus 30 plus
50, and its gross check takes the open order's notional as ``old``. A replace
to a sell on instrument 7, or to a buy on instrument 8, is dropped whole with
UNKNOWN_ID. In the small build the order entry arrives in the beat after the
header, so this rejection is a late one (see Verdicts and egress).

The host keeps every maximum notional and every gross limit below ``2^62``, so
an entry that passes its static checks has a notional below ``2^63`` and
headroom stays within a signed 64-bit value.

Free slots. An entry of a beat accepted at edge ``t`` whose key has no slot
takes the lowest way of its set that holds no slot or an empty slot, judged as
the table stands after the writes of edge ``t + 1``. A way is not taken when an
entry of a beat accepted at edges ``t − 4`` to ``t − 1``, or of an earlier lane
of the same beat, touches a slot in it or creates one there (an entry touches
or creates a slot when its message passed the framer's checks and its account
and instrument are configured, and it was not rejected with CAPACITY for a full
slot set, whatever its later outcome). Such an entry creates the slot of its own key, so a later
entry of the same key in that window finds that way as its slot and is not
kept out of it. An empty slot is also not taken while a report that reads
the report copy for a key of the same set (see Ingress ready for which reports
do) has its last beat accepted at edges ``t − 10`` to ``t − 3``, because that
report may still move its position. When the way held an empty slot of
another key, that slot is gone whatever becomes of the entry, and a later
entry or report for its key finds no slot, also one of a beat accepted at
``t + 1`` to ``t + 4`` while the table still shows it. When the entry then
writes no slot (rejected in neutralize mode, a rejected single order, or an
entry that only touches), the way holds no slot. For example, a slot whose
quote was cancelled on both sides and whose position is flat, but which an
in-flight entry kept from being freed, is taken by the next new key of its set.

Limits change exposure only through headroom. When an account's gross limit is
changed, headroom moves by the difference between the new and old limits, so
headroom may become negative, and then only entries that leave it at or above
zero pass.

Verdicts and egress
-------------------

The account's mode, neutralize or reject-message, is read with the header,
and a message rejected with ACCOUNT counts as neutralize mode.

A message rejected at message level is dropped whole in either mode, and so is
a single order (new order, replace) whose entry is rejected. Nothing of it
appears on egress and it changes no state. Its notice has the dropped flag and
the message reason, which for a single order dropped for its entry is 0 in
neutralize mode and ENTRY in reject-message mode. A message dropped this way leaves
its egress slots empty, so later messages keep their latency.

**Neutralize mode.** The entries of a mass quote are judged one by one. A
rejected entry leaves with its bid and ask quantities (bytes 12 to 15 of the
entry) set to zero, and every other byte unchanged. The message keeps its
length, and each beat accepted at edge ``t`` is due on egress at edge
``t + L``.

**Reject-message mode.** The message is held in the egress buffer. Each entry
is judged as if every earlier entry of the message had been accepted. An
earlier entry rejected with INSTRUMENT or CAPACITY counts as absent. Any other
counts as accepted and creates its slot when its key had none. When every
entry passes, the whole message is due at edge ``t_last + M``, where
``t_last`` is the edge at which its last beat was accepted. When any entry is
rejected, the message is dropped whole with reason ENTRY and all its effects
are taken back (see Restore).

**Egress order.** Egress keeps ingress order. Every egress beat is transferred
at the first edge at or after its due edge at which ``egr_tready_i`` is high and
every earlier egress beat has been transferred. ``egr_tvalid_o`` is never
asserted for a beat before its due edge.

**Late rejection in neutralize mode.** A message-level rejection that becomes
known while the message is in flight (a framing error on a later beat, the
order entry of a single order in the small build, or a kill abort) is decided
at the select edge ``t_b + 5`` of the beat ``b`` that reveals it, accepted at
edge ``t_b``. When ``t_b − t_first ≤ L − 6`` the message is dropped whole. Else
its first beat has already been committed to egress, and the revealing beat
leaves with ``egr_tlast_o`` and ``egr_tuser_o`` set (the abort flag) and its
other bytes as received. Any later beats up to the ingress ``tlast`` are
discarded by the framer (see Ingress ready). The TCP engine discards an aborted
message. When the last beat that reached egress has already been transferred (a
kill abort while ingress was paused), the gate sends one extra beat with
``tkeep`` all zero, ``tlast`` and
the abort flag. That beat is the framer's own: when no beat of the open
message is accepted at the kill abort's edge ``k + 8``, the framer ends the
message with a beat that has ``tkeep`` all zero, counts as accepted at
``k + 8`` and is the revealing beat (``t_b = k + 8``). So it is due at
``k + 8 + L`` unless the message is dropped whole, and the message's notice
counts from ``t_last = k + 8``.

Reject-message mode never aborts, because a held message is not released until
its last beat has been judged.

Restore
-------

Three kinds of message may already have written quote slots and headroom when
they are rejected: a mass quote dropped with reason ENTRY (reject-message mode),
a mass quote dropped with reason LENGTH for a framing error found on a beat
after its first, and any aborted message. The gate takes their writes back.
Each slot the message wrote gets back its quote exactly as it stood before the
message: both prices, both live quantities, the multiplier, the notional, the
version and whether the version is closed. Positions, open orders and credits
that execution reports made meanwhile stay, and the account's headroom ends as
its gross limit less the exposure of its slots after the restore.

A restored quote is an ordinary live quote. A report that names its version
acts on it as on any other, so a fill lowers its live quantity and returns its
notional.

Conservative fill rule. While such a message is undecided, a fill for the
quote it replaced finds a newer version and moves only the position. After the
restore the old quote is back with its full live quantity, which overstates
exposure until the slot is next quoted, cancelled or filled. The reference
model applies the same rule.

Fence. When a message of one of these three kinds, of account ``A``, ends at
select edge ``d`` of its last beat, every later message of ``A`` whose first
beat is accepted at or before edge ``d + F`` is rejected with FENCE, where
``F = 16 + ceil(count / LaneCount)`` cycles and ``count`` is the entry count
of the message that set the fence. For an aborted message the last beat is the
one that revealed the rejection. A fenced message is dropped whole, makes no
headroom change and no slot change but the clear of a way that it takes from
another key's empty slot (see Free slots), and sets no fence itself. Since the fence is
known before a fenced message's first select stage, nothing of it ever needs
undoing. A kill abort with no beat accepted at edge ``k + 8`` ends the open
message with a beat of its own at that edge, so ``d = k + 13``. A single order dropped for its entry, and any message rejected at its
header, has written nothing, so it sets no fence.

A restore writes the quote fields alone and never the position or the open
orders. A slot that the restored message created, or took over from an empty
slot of another key, keeps the message's key and gets an empty quote back
(prices, quantities, multiplier, notional and version 0, version closed). It
keeps any position or open order that a report or a single order gave it in the
meantime. When it holds nothing it is empty, so the next new key of its set can
take it (see Free slots in Exposure), and otherwise a report frees it once it
is empty, as any slot.

Reports on an undecided quote. A mass quote that passed the framer's header
checks is undecided from its first beat until its last beat (the beat that
revealed its rejection, when it ended early) has passed the write stage, and a
mass quote that is taken back stays undecided until its last restore write. A
quote report whose last beat is accepted at edge ``r`` acts only on the
position, exactly as under the in-flight rule of Execution reports, when its
slot's live quote, as the report reads it in the cycle that ends at edge
``r + 9``, was written by a mass quote (the slot's account, the session and the
upper 24 bits of the live version equal the message's account, session and
``sequence[23:0]``) that

* has its first beat accepted at or before edge ``r + 5`` and its last beat at
  or after edge ``r + 6``, or
* is taken back and makes a restore write at edge ``r + 10`` or later.

Such a report changes no quote, closes no version, returns no notional and
frees no slot, so after the take-back the account's headroom is again its
gross limit less the exposure of its slots. For example, a fill of the quote
that a dropped reject-mode message replaced, read while the restore is still
writing, moves the position and nothing else.

Restore timing. Every beat that writes the quote of at least one slot at its
write edge ``t + 6`` appends one row to the undo log, whatever becomes of its
message. A row holds, for each lane that writes a quote, the slot and its key
and quote as they stood before the write. A message that is taken back joins
the restore list at edge ``d + 1``, where ``d`` is the select edge of its last
beat, with the rows of its own beats. One that appended no row does not join. The restore reads rows in the cycle that
ends at edge ``x + 1`` when the list holds a take-back with rows left after
edge ``x`` and the write-pool count after edge ``x`` (see Ingress ready) is at
most ``9 × LaneCount + 8``. Rows are numbered from 0 after reset in the order
they are appended, and the even and odd rows lie in two RAMs, one row of each
per cycle. The restore takes the take-back whose fence ends first, the earlier
message on a tie, and reads its two newest rows not yet read. When it has one
row left, the second row is the newest unread row of the take-back whose fence
ends next, if that row's number has the other parity, and otherwise the cycle
reads one row. The rows read in the cycle that ends at edge ``x + 1`` are
written at edge ``x + 2``, the first take-back's rows first and the newer row
first, each slot of a row as one restore write, in lane order. A take-back leaves the list when its last
row has been read. For example, in the small build a reject-mode mass quote of
40 entries dropped with select edge ``d`` is restored by the cycles that end
at ``d + 2`` to ``d + 21`` when nothing else waits. A one-entry drop that
ends three cycles later has the nearer fence, so its row is read in the cycle
after it joins, together with the long one's newest unread row when that row
has the other parity.

Reject notices
--------------

Every message with a rejection (a message-level reason, a rejected entry, or an
abort) produces one notice. A notice is a sequence of 16-byte words packed into
beats like a message, ``tkeep`` marking the words used in the last beat.

Word 0:

====== ===== ============ ===================================================
offset bytes field        meaning
====== ===== ============ ===================================================
0      1     type         the message's type byte
1      1     session      the message's session byte
2      2     count        the message's entry count
4      4     sequence     the message's sequence
8      2     account      the message's account
10     1     reason       message reason, 0 when only entries were rejected
                          in neutralize mode
11     1     flags        bit 0 neutralized entries (a mass quote in
                          neutralize mode that passed or was aborted with
                          a rejected entry, so never with bit 1), bit 1
                          dropped whole, bit 2 aborted
12     4     client id    the message's client id
====== ===== ============ ===================================================

Let ``n`` be the number of entries that were judged. Every entry of a message
is judged unless a message-level reason is found. Then only the entries of the
beats before the one that revealed the reason are judged, which are none when
it was found at the header. For example, a mass quote whose third beat brings a
framing error has ``n`` equal to the entries of its first two beats. Word 0 is followed by
``ceil((ceil(n / 8) + n) / 16)`` words that hold one byte string. Its first
``ceil(n / 8)`` bytes are the rejected-entry bitmap, bit ``j mod 8`` of byte
``j / 8`` set when entry ``j`` was rejected. The next ``n`` bytes are the reason
bytes, entry ``j`` at byte ``ceil(n / 8) + j``, 0 for an accepted entry. The
rest of the last word is zero. For example, a mass quote of 3 entries with
entry 1 rejected for its collar has words 0 and 1, and word 1 starts with the
bytes ``0x02 0x00 0x15 0x00``. In reject-message mode the reasons are those
found when each entry was judged as if the earlier ones had passed, and the
bitmap marks every entry with a reason.

A notice never takes more words than its message took positions at the
ingress, so notices keep pace with the ingress.

Beat ``i`` of a notice, from 0, is due at edge ``t_last + 7 + i``, where
``t_last`` is the edge at which the message's last beat was accepted. That is
its ``tlast`` beat, except after a long or ``tkeep`` framing error, where the
message ends at the beat that revealed the error and the beats after it up to
``tlast`` belong to no message. A type or count error at the header ends the
message at its ``tlast`` beat. Notices leave in message order, each beat at the
first edge at or after its due edge at which ``ntc_tready_i`` is high and every
earlier notice beat has left.

Latency
-------

``L`` is 12 cycles and ``M`` is 6 cycles in both builds.

====== ==================================== =========================================================
figure definition                           exact when
====== ==================================== =========================================================
L      first beat accepted at edge ``t``    neutralize mode, ``egr_tready_i`` high, and every earlier
       leaves at edge ``t + 12``            egress beat has left by then
M      last beat accepted at edge ``t``,    reject-message mode, ``egr_tready_i`` high, and the
       first beat leaves at edge ``t + 6``  previous message has already left
====== ==================================== =========================================================

L is the same for every type, size and hazard. A short held message behind a
long one, and mixed modes on one egress, wait in order, because egress keeps
ingress order and held messages are released whole.

At most one message starts per beat. At 320 MHz the message rates are:

============================== ================ ================ =================
message                        small, beats     large, beats     large, payload
============================== ================ ================ =================
cancel, mass cancel            1                1                41 Gb/s
new order, replace             2                1                82 Gb/s
mass quote of n entries        n + 1            ceil((n+1)/4)    164 Gb/s at n = 3
============================== ================ ================ =================

Ingress ready
-------------

``ing_tready_o`` is low in a cycle exactly when one of these holds at the edge
that starts it:

* the internal reset is asserted or init has not finished;
* the beats held in the egress path, counted from the edge at which they were
  accepted until they are transferred or discarded, number at least
  ``EgressDepth − 32`` (224 large, 992 small);
* the notices not yet fully transferred, counted from edge ``t_last + 6``,
  number at least 24 (with ``ntc_tready_i`` high this never happens, because a
  notice takes no more beats than its message, so at most 19 notices wait);
* mass cancels of a kill were waiting in the cycle that ends at that edge, and
  after the edge no message is open at the ingress or the open one is being
  discarded;
* a copy of an open-order bank holds 7 or more queued writes after the edge
  before (edge ``e − 1`` for the cycle that starts at edge ``e``), as
  Execution reports counts them;
* the quote-slot write pool count after the edge before (edge ``e − 1`` for
  the cycle that starts at edge ``e``) is above ``9 × LaneCount + 8`` (17
  small, 44 large). The count after edge ``x`` is the number of reads plus
  the number of live pool entries:

  - An entry is read at ingest when its message is a mass quote, new order or
    replace that the framer gave no message reason at its header (type,
    length, session and sequence all pass), the message is not injected, the
    entry's beat has no framing error and follows none in its message (the
    beats a kill abort discards after its revealing beat are not read), the
    entry lies within the header's count, and the entry's instrument is below
    ``InstrumentCount``. The entries of the beat accepted at edge
    ``t`` are read in the cycle that ends at edge ``t + 1``, from lane copy
    ``j`` for lane ``j``, in the bank given by the low bits of their set. The
    reads counted after edge ``x`` are those of the beats accepted at edges
    ``x − 5`` to ``x − 1``.
  - Every slot write (an entry's write at edge ``t + 6``, also the clear of a
    way taken from another key's empty slot by an entry that writes no slot, a
    report's write, a restore's write) goes to the live entry of its slot (set and way) if there
    is one, else to the entry that an earlier write of the same edge opened for
    that slot, else it opens an entry at the lowest index (of 80 large, 32
    small) not live after the edge before, the writes of one edge taken in
    the order entry writes by lane, report write, restore writes (the first
    row read by lane, then the second row by lane). It
    makes the entry pending in every copy (the lane copies and the report
    copy). Entries of one beat on one slot make a single write, in the lane
    of the last of them, and the beat's undo row holds that slot once, in the
    same lane. For example, when lanes 0 and 2 of a beat quote slot X and
    lane 1 quotes a new slot Y, the write of lane 1 comes first and Y opens
    the lower entry.
  - A copy is free for a bank in a cycle in which it does not read that bank.
    The report copy reads one bank for each report and each peek. A report
    whose last beat is accepted at edge ``r`` reads it in the cycle that ends
    at edge ``r + 9`` when it is a quote report whose account and instrument
    are below their counts and whose side byte is 0 or 1 (in the bank of the
    set of its account and instrument, whether or not a slot holds that key),
    or a single-order report that finds its open order (in the bank of the set
    of its account and the order's instrument). No other report reads it. A
    write of ``PEEK_START`` that is not ignored, with its W handshake at edge
    ``w``, reads it in the cycle that ends at edge ``w + 2``, or at ``w + 3``
    when a report reads it in the cycle that ends at ``w + 2``. The peek's
    bank is that of the set of ``PEEK_ACCOUNT`` modulo the account count and
    ``PEEK_INSTRUMENT`` modulo the instrument count. A report that reads
    the report copy writes one slot at edge ``r + 12`` when a slot holds its
    key (its account and instrument, or the order's instrument for an order
    report) after the writes of edge ``r + 11``, and that slot is the one it
    writes. Its write goes behind the entry writes of edge ``r + 12``. No
    other report writes a slot, and a peek writes none. In each cycle after
    init each bank drains the first entry, in index order from its pointer
    and wrapping, that is live, lies in the bank and is pending in a copy
    that is free for the bank. The entry stops being pending in those
    free copies, unless a write goes to it in the same cycle, and the bank's
    pointer (0 after reset) moves to the index after it. An entry is live while
    it is pending in some copy.

  With every entry on one slot the count stays at ``5 × LaneCount + 1``, and
  a bank that its lanes read in every cycle holds no more than the slots
  written in it, so this needs more than ``4 × LaneCount + 8`` distinct slots
  (12 small, 24 large) written in banks that their lanes keep reading, or
  dense writes and restores to distinct slots;
* a take-back in the restore list still has rows to read after the edge before
  (edge ``e − 1`` for the cycle that starts at edge ``e``), and its fence ends
  at edge ``d + F`` with ``e ≥ d + F − 3`` (see Restore);
* the restore list (16 places) holds ``n`` take-backs after edge ``e − 1`` and
  ``m`` beats that end a mass quote (its last beat, or the beat that revealed a
  framing error or an abort) were accepted at edges ``e − 6`` to ``e − 1``,
  with ``n + m ≥ 14``, which needs many take-backs whose restores wait for the
  write pool;
* some bank store of the instrument table holds 7 or more updates after the
  edge that starts the cycle (see Updates), which needs updates for one bank while a lane reads changing rows
  of that bank in nearly every cycle.

A dropped beat is discarded at its due edge. A beat that the framer discards
stops counting at edge ``t + L``, where ``t`` is the edge that accepted it,
whatever the account's mode. The framer discards every beat of a message with
a type or count error, and the beats after the one that revealed a framing
error or a kill abort, up to and including the ingress ``tlast``. The
revealing beat is the last beat of its message, so it leaves with the abort
flag, or it is discarded with its message at its due edge, ``t + L`` or, when
held, ``t + M``. For example, when the three beats of a mass quote with a count
error are accepted at edges 100, 101 and 102, they stop counting at edges 112,
113 and 114, also when its account is in reject-message mode.

Injected mass cancels are held in the egress path as well. Each one counts from
the edge after the one at which it enters until it is transferred. The
framer's zero-keep beat of a kill abort counts from edge ``k + 9`` until it is
transferred or discarded.

With ``egr_tready_i`` and ``ntc_tready_i`` high and no kill, ``ing_tready_o``
stays high at full ingress load, including every entry on one slot and every
message rejected.

Execution reports
-----------------

A report is 32 bytes and travels as a packet of its own on the report stream,
which has the build's stream width. In the small build it takes two beats with
``tkeep`` all ones and ``tlast`` on the second. In the large build it takes one
beat with ``tkeep`` set for bytes 0 to 31 only and ``tlast`` set. A packet of
any other shape is discarded up to its ``tlast`` and counted in
``REPORTS_UNKNOWN``.

====== ===== ============ ===================================================
offset bytes field        meaning
====== ===== ============ ===================================================
0      1     type         1 ack, 2 fill, 3 cancel, 4 exchange reject
1      1     session      session of the quote or order
2      2     account      account
4      4     instrument   instrument id
8      1     side         0 bid or buy, 1 ask or sell
9      1     kind         0 quote, 1 single order
10     2     quantity     filled quantity (fill), else ignored
12     4     price        execution price, informational
16     4     reference    quote version (kind 0) or client id (kind 1)
20     12    reserved     ignored
====== ===== ============ ===================================================

The gate takes one report every two cycles. In the small build
``rpt_tready_o`` is high from the end of init. In the large build it is low in
the cycle after each edge at which a report beat was accepted, and high
otherwise from the end of init. The report path never waits for the order
path. The order path waits for reports only through the open-order bank hold
and the write-pool hold in Ingress ready.

* A quote fill always moves the position (bid fill up, ask fill down). When its
  version is the slot's live version it also lowers that side's live quantity
  by the filled quantity, or to zero when less is left, and returns
  ``|quoted price| × removed quantity × stored multiplier`` to headroom.
* A quote cancel or exchange reject for the live version zeroes that side and
  returns its notional. For another version it does nothing.
* A single-order report (any kind but 0) acts on the open order with its
  account and client id (the reference field). The report's instrument and
  side are ignored, and the order's own are used. A fill takes the filled
  quantity out of the order, or the open quantity when less is left, and the
  position moves by the quantity taken. The open notional falls by
  ``|price| × taken × multiplier``, with the price and multiplier stored with
  the order. An order whose quantity reaches zero is removed. An order cancel
  or exchange reject takes out the whole open quantity and removes the order.
* An ack changes nothing except that it marks the version acknowledged.
* A position saturates. A fill that would take it above ``2^31 − 1`` or below
  ``−2^31`` leaves it at that bound, counts once in ``FILLS_SATURATED``
  and otherwise acts as any fill (live or open quantity, notional, headroom).
  This holds for quote and single-order fills, and for a fill that moves only
  the position under the in-flight rule or the conservative fill rule.
* A quote report whose side byte is neither 0 nor 1 is counted in
  ``REPORTS_UNKNOWN`` and changes nothing. A single-order report ignores its
  side byte, whatever its value.
* A report for a slot or order that does not exist is counted and changes
  nothing. So is a report whose account is not below the account count, and a
  quote report whose instrument is not below the instrument count. A report
  type other than 1 to 4 changes nothing either, and counts in
  ``REPORTS_IN`` only, unless a rule above counts it in ``REPORTS_UNKNOWN``.
* Open orders are keyed by account and client id. An order's set is the low
  ``S`` bits of ``client_id ^ (client_id >> S) ^ account``, where ``S`` is 9
  in the small build and 12 in the large build, and each set holds 4 orders.
  The two lowest bits of the set choose its bank. An accepted new order adds
  an order, and an accepted replace rewrites the open order's price, quantity
  and multiplier, and keeps its instrument and side (see Exposure). A new
  order that finds its set of the open-order table full is rejected with
  CAPACITY.

A report whose last beat is accepted at edge ``r`` is applied between the beats
accepted at edges ``r + 8`` and ``r + 9``. Every entry of a beat accepted at or
before ``r + 8`` is judged without it, and every entry of a later beat with it,
for the gross, long and short checks alike. Two reports are applied in arrival
order.

In-flight rule. A quote report acts on the live quote only when no quote entry
of a beat accepted at edges ``r + 4`` to ``r + 8`` touches the same slot. An
entry touches a slot when its message passed the framer's checks, its account
and instrument are configured, and it was not rejected with CAPACITY for a full
slot set, whatever its later outcome. The entries of a beat that reveals a framing error failed
the framer's checks and touch nothing, while those of the beat that reveals a
kill abort are not judged but do touch their slots. When such an entry exists,
the report moves only the position, exactly as if that entry had replaced the
quote, and it neither closes the version nor frees the slot. This is conservative, because an entry
that is later rejected at message level leaves the old quote live with its full
quantity until the slot is next quoted, cancelled or filled. The reference
model applies the same rule. The window starts at ``r + 4`` because the
removed notional is multiplied out from the quote as it stands after the beat
accepted at ``r + 3``.

A report finds its slot when the slot holds the report's account and
instrument after the beats accepted up to edge ``r + 5`` have been applied. A
slot that a beat accepted at ``r + 6`` to ``r + 8`` creates is not found, so
such a report is counted as one for no slot. Single-order reports follow the
same rule, with quantity and notional as they leave the open order: a fill
moves the position, and a fill, cancel or exchange reject lowers the open
quantity of its side and the open-order notional and returns that notional to
headroom.

A quote version is closed when an ack, a cancel or an exchange reject for that
version is applied while it is the live version, and a new quote written to the
slot opens its own version. A slot that an order creates holds no quote (prices,
quantities, multiplier and version 0) and its version is closed. A slot is
freed when a report that finds it, and to which the in-flight rule does not
apply, leaves its live quantities, open quantities and position all zero with a
closed version. That holds for a report that changes nothing too, for example
an ack for another version. An order entry of a beat accepted at ``r + 7`` or
``r + 8`` on a slot that the report frees creates the slot again, as an order
does on a key without a slot, so the slot comes back holding no quote. The
freed way can be taken by a new key in a beat accepted at or after edge
``r + 11``. A beat accepted at ``r + 9`` or ``r + 10`` still finds the way
taken by the freed slot's key, so an entry of that key finds the way as its
slot, although for its checks the slot holds nothing. A rejected entry of that
key changes no slot, as for a key without a slot, also in neutralize mode.

Single-order reports and order messages. The open-order table is read when a
message starts and written only once its verdict is known, so a single-order
report and an order message of the same account and client id that come close
together are ordered by the rules below. Let ``r`` be the edge at which the
report's last beat was accepted, and for an order message let ``f`` be the edge
of its first beat and ``l`` the edge of the beat with its order entry
(``f = l`` in the large build).

* The report acts on the orders left by every earlier report and by every new
  order and replace with ``l ≤ r − 3``.
* The open-order checks of a message (DUPLICATE, UNKNOWN_ID and a full order
  set) see the reports with ``r ≤ f − 1``. The order that a replace takes over
  for its checks and its notional is the one left by the reports with
  ``r ≤ l − 2``.
* A replace is rejected with UNKNOWN_ID when a fill, cancel or exchange reject
  of its account and client id has ``r`` from ``l − 1`` to ``l + 2``. In the
  small build this is found on the entry beat, so it is a late rejection (see
  Verdicts and egress).
* Otherwise a report and a message that fall outside these windows do not see
  each other. A new order or cancel is then judged without the report, and a
  report for a new order not yet seen finds no order.

For example, in the large build a fill accepted at edge 100 rejects a replace
of its order accepted at edges 98 to 101, is seen by a replace accepted at edge
102 or later, and acts on the order as rewritten by a replace accepted at edge
97 or earlier.

Single orders in flight. The open-order checks of a message whose first beat
is accepted at edge ``f`` see every new order and replace with ``l ≤ f − 2``.
A single order with ``l = f − 1``, or for a replace also ``l = f − 2``, is
still undecided. It counts in the ways listed below when it passed the framer's
checks (TYPE to SEQUENCE) and its own open-order checks, whatever its later
outcome.

* A new order of the same account and client id with ``l = f − 1`` makes a new
  order a DUPLICATE, and counts as open for a cancel.
* A new order of the same set with ``l = f − 1`` holds a way in the full-set
  check of a new order.
* A new order or replace of the same account and client id with ``l = f − 1``
  or ``l = f − 2`` makes a replace UNKNOWN_ID.

Open-order banks. Each of the 4 banks keeps two copies of its rows. The
first copy is read at edge ``f + 1`` by the first beat of every message of
type 1 to 3, and the second at edge ``r + 1`` by every single-order report
whose account is below the account count. An accepted new order or replace
writes its bank at edge ``l + 6``, and a fill, cancel or exchange reject that
found its order writes at edge ``r + 5``. Both copies take every write from one
queue of 16 entries. At each edge a copy that is not read takes the oldest
write it has not yet taken, so its level after edge ``e`` is its level after
``e − 1``, plus the writes at ``e``, less one when it held a write and was not
read at ``e``. The ingress hold in Ingress ready counts these levels. For
example, one-beat cancels that all read one bank stop its first copy from
draining, and fills of orders in that bank then raise the hold after seven of
them.

Kill
----

Kill comes from a host write of ``KILL``, from the pin, or from the watchdog.
Its scope is all sessions, one session or one account. A message is in scope of
an active kill if the all-scope kill, its session's kill or its account's kill
is set.

The pin is synchronized by two flops. ``kill_i`` must stay high for at least
two cycles of ``clk_i``, and a shorter pulse may be missed. A kill that the
synchronizer sees for any number of cycles sends its mass cancels. While the
synchronized pin is high the all-scope kill is set. The watchdog sets the
all-scope kill when ``WATCHDOG_PERIOD`` clock cycles pass without a write to
``HEARTBEAT``. It counts cycles, not time of day, so a time step cannot fire
it. A period of 0 turns it off, and a write that changes the period restarts
the count as a heartbeat does. An unkill clears the kill of its scope, and new
messages see that through the same path as a kill: with ``u`` the edge that
clears it (the ``KILL`` write's W handshake, or the edge at which the second
synchronizer flop falls), a message whose first beat is accepted before
``u + 4`` is still judged against the kill, and one accepted at or after
``u + 4`` is not. The pin's fall clears only the kill that the pin set, so an
all-scope kill set by a ``KILL`` write or by the watchdog stays. An all-scope
unkill while the synchronized pin is high has no effect, on a host's kill too.
An all-scope unkill clears a watchdog kill, and with no heartbeat since its
expiry the watchdog sets it again at the same edge, as a kill set at that edge,
which sends its mass cancels again.

A ``KILL`` write whose scope is 3, whose session scope names a session at or
above the session count, or whose account scope names an account at or above
the account count is refused. It gets SLVERR, changes no kill state and adds
one to ``KILLS_REFUSED``. The same holds for an unkill with such a scope.

Let ``k`` be the edge at which a kill is set (the ``KILL`` write's W
handshake, the second synchronizer flop, or the watchdog expiry).

* A message whose first beat is accepted before ``k + 4`` is not rejected by
  this kill.
* Every message in scope whose first beat is accepted at or after ``k + 4`` is
  rejected with KILL and dropped whole.
* A message still open at the ingress at edge ``k + 8`` (first beat accepted,
  last not yet, and not already discarding after an error) is aborted at that
  edge as for a framing error, whatever its scope, so that the mass cancels
  never wait for the trading engine. Its notice gives reason KILL unless the
  header already gave one. Its remaining beats are discarded. This
  counts as an abort in either mode, so its writes are taken back and it sets
  a fence, and a held reject-mode message ended this way is never sent.
* For each affected session (the sessions that ``SESSION_ENABLE`` holds before
  edge ``k + 6`` for the all-scope kill, those of its account group for an
  account kill, the one session for a session kill), the gate injects one mass
  cancel into the pipeline, with ``ing_tready_o`` low for its beats. Its header
  has type 5, the session, count 0, sequence 0, account ``0xffff`` (or the
  account for an account kill), flags ``0x8000`` and client id 0. It is never
  rejected, follows every earlier message on egress, and counts in ``MSG_IN``
  and ``MSG_PASSED`` as a message sent whole.
* The mass cancels of a kill wait for injection from edge ``k + 6`` and are
  injected one per cycle whenever no message is open at the ingress. A message
  whose remaining beats are being discarded (after an abort or a framing
  error) does not hold them back, so its later beats wait behind them. The
  first enters at edge ``k + 8``, or at ``k + 9`` behind a message that ends or
  is aborted at ``k + 8``.
* Injection pauses in any cycle that starts with ``EgressDepth − 32`` or more
  beats held in the egress path, counted as in Ingress ready. With
  ``egr_tready_i`` high this does not happen.
* With ``egr_tready_i`` high, and no mass cancel of another kill waiting, every
  mass cancel leaves by edge ``k + 8 + SessionCount + L + 4``.
* With ``egr_tready_i`` high, whatever else waits and however often kills come,
  every mass cancel of an all-scope or session kill (by host, pin or watchdog)
  leaves by edge ``k + 8 + 3 × SessionCount + L + 4``, and every mass cancel of
  an account kill leaves by edge
  ``k + 8 + (2 × AccountCount + 1) × SessionCount + L + 4``. That is ``k + 30``
  and ``k + 282`` in the small build, and ``k + 48`` and ``k + 16,416`` in the
  large build.

Waiting mass cancels are kept as one per session for the all-scope and session
kills and one per account for the account kills, so a kill that finds the same
mass cancel still waiting adds no second one. A mass cancel injected at the
edge at which a later kill's cancels join the waiting set (``k + 6``) no longer
counts as waiting, so that kill adds its own. They are injected in groups, and
each group is injected to its end before the next one starts. A session group
takes every session cancel waiting when it starts, in session order, each with
account ``0xffff``. An account group takes one waiting account, over the
sessions that ``SESSION_ENABLE`` holds before the edge at which the group
starts, in session order. The next group is a session group when session
cancels wait and either no account waits or the last group was an account
group. Otherwise it is an account group. So when both kinds
wait the groups alternate. After reset the last group counts as a session
group. Accounts take their turns round-robin, from the account after the last
one served (account 0 is served first after reset) up, wrapping at the
account count. At every edge after which ``SESSION_ENABLE`` holds no session,
every waiting account is dropped and sends nothing, also one whose cancels
join at that edge. An account group that starts at such an edge still takes
its account, over the sessions enabled before it.

A session cancel that is still waiting in the session group being injected is
not added again by a new kill. An account kill that comes while its own account
group is being injected waits for a new turn, and then sends the account's mass
cancels again.

For example, an account kill of account 9 while an all-scope kill of 8 enabled
sessions is still being injected waits for those 8 and then sends its own 8.
If accounts 3 and 20 wait and account 9 was served last, account 20 goes before
account 3, and a session group goes between them if session cancels wait.

Throttle
--------

Each session and each account has a message bucket and an entry bucket. Levels
are kept in micro-tokens (one token is 1,000,000), so the refill needs no
divide. A bucket's rate ``R`` is in tokens per millisecond, which is ``R``
micro-tokens per nanosecond.

At the first beat of each message that passes every check before THROTTLE, with
start-of-frame time ``t``, the message's four buckets are refilled: ``elapsed``
is ``t − last`` when ``t > last`` and 0 otherwise, capped at 1,000,000. The
level becomes ``min(level + elapsed × R, R × 1,000,000)``, so it never holds
more than one millisecond's worth, and ``last`` becomes ``max(last, t)``. A time
step backwards therefore refills nothing. The message passes when both message
buckets hold at least one token and both entry buckets at least ``count``
tokens. It then takes those tokens from all four. Otherwise it is rejected with
THROTTLE and takes nothing. Messages rejected by an earlier check, and injected
mass cancels, neither refill nor take anything. A bucket not enabled always
passes and is not changed. Configuring a bucket fills it to one millisecond's
worth, and its first refill after that only sets ``last``.

Updates
-------

Table updates are staged in ``STAGE_INDEX`` and ``STAGE_DATA0`` to
``STAGE_DATA7`` and queued by a write to ``COMMIT``. The queue holds 8 updates.
A commit that finds it full, or names kind 0, 6 or 7, gets SLVERR and queues nothing.
So does an account commit whose long or short limit (staged words 2 and 3) is
``2^31`` or more, because positions are signed 32-bit values and a larger limit
would let fills wrap them. Every such account commit counts in
``LIMITS_REFUSED``, also when the queue was full.
The queue counts as full for a commit accepted at edge ``e`` when it held 8
updates before that edge, even if one of them is applied at ``e``.

Updates are applied between messages so that every message sees one table. At
each edge ``e`` at which ``ing_tready_o`` is high and no message is open at the
ingress (the previous message's last beat has been accepted, or none has
started), the oldest queued update whose commit was accepted at or before edge
``e − 2`` is applied. It applies to the message whose first beat is accepted at ``e``, if
any, and to every later message. At most one update is applied per such edge.
While the framer is discarding beats up to a ``tlast``, a message counts as
open.

Every update takes effect exactly by this rule, whatever the read load on the
tables. To keep that promise the instrument table may hold the ingress for a
cycle now and then (see Ingress ready), and its writes follow a rule the
testbench can predict. The table has one copy per lane, each in four banks by
instrument id mod 4, and a store of 8 updates per bank. In cycle ``n`` (from
edge ``n − 1`` to edge ``n``) lane ``l`` reads the instrument of the entry that
lane ``l`` carries in the beat accepted at edge ``n − 1``. It reads when the
beat holds an entry position there that the framer did not discard (a position
up to the entry count, in a message whose type and count passed and on a beat
without a framing error) and the instrument id is below the instrument count.
The read is of a new row unless lane ``l`` read the same instrument in cycle
``n − 1``.

* An instrument update applied at edge ``e`` joins its bank's store at edge
  ``e + 1``.
* In every cycle, each lane writes the oldest update of each bank that it has
  not written yet, unless it reads a new row of that bank in that cycle.
* An update leaves the store at the edge at which the last lane has written
  it.

For example, back-to-back quotes on one instrument read a new row only after a
beat without an entry in that lane, so every bank is written in nearly every
cycle and the stores stay nearly empty.

========== =========== ==================================================================
kind       index       data
========== =========== ==================================================================
1 instr    instrument  0 reference price (signed), 1 band, 2 [15:0] multiplier and
                       [31:16] maximum quantity, 3 and 4 maximum notional (low, high),
                       5 [1:0] tick class, [8] restricted, [16] configured,
                       [24] collar source (0 host price, 1 market data)
2 account  account     0 and 1 gross limit (low, high), 2 long limit, 3 short limit,
                       4 [0] mode (0 neutralize, 1 reject-message), [16] configured
3 throttle bit 15 0    0 message rate, 1 entry rate, 2 [0] enabled
           session,
           1 account;
           [14:0] id
4 max age  ignored     0 [30:0] market-data maximum age, in units of the age counter
5 clear    ignored     none, the market-data table is swept
========== =========== ==================================================================

``CONTROL``, ``SESSION_ENABLE``, ``SEQ_RESYNC`` and the tick class registers
are not queued. A write of one of them with its W handshake at edge ``w``
applies to the header of every message whose first beat is accepted at or
after edge ``w + 2``, and to the entries of every beat accepted at or after
``w + 2``, also within a message already open. It applies to no header or entry
of a beat accepted before ``w − 2``. A beat accepted from ``w − 2`` to
``w + 1`` may see either value.

Audit
-----

One record goes to a host ring in memory per message, including dropped and
injected ones. A record is 32 bytes, followed by 16 bytes for each further 128
entries of accept bitmap.

====== ===== ============ ===================================================
offset bytes field        meaning
====== ===== ============ ===================================================
0      8     time         ``tod_ns_i`` at the edge the first beat was accepted
8      1     type
9      1     session
10     2     count
12     4     sequence
16     2     account
18     1     reason       message reason
19     1     flags        as in the notice
20     4     client id
24     2     reason set   bit ``c − 0x10`` set when some entry had reason ``c``
26     6     bitmap       accept bitmap, entries 0 to 47
32     16    bitmap       entries 48 to 175, when count > 48
48     16    bitmap       entries 176 to 255, when count > 176
====== ===== ============ ===================================================

The record is made when the message ends at the decision stage, at edge
``t_last + 6``, with the message reason and flags that its notice has (both 0
when it has no notice). Bit ``j`` of the accept bitmap is set when entry ``j``
was judged and not rejected, so it is clear for every entry of a message
rejected at its header. Unused bytes of the last word are zero.

The ring starts at ``AUDIT_BASE`` and is ``AUDIT_SIZE`` bytes long, a power of
two of at least 256. The gate owns ``AUDIT_HEAD`` and the host owns
``AUDIT_TAIL``, both byte offsets. The ring is empty when they are equal, and a
record is written only when it leaves at least 16 bytes free. Records are made
only while ``AUDIT_CONTROL.enable`` is set, so a write of it at edge ``w``
decides for the records made at edge ``w + 1`` and later. A write of
``AUDIT_SIZE`` sets ``AUDIT_HEAD`` to 0, so the host changes the base and size
while audit is off and idle, and then sets ``AUDIT_TAIL`` to 0 as well.

A record enters an internal FIFO of 8 records at edge ``t_last + 6``. A record
that finds 8 records in the FIFO before that edge (the one being written
included) is dropped. The writer handles the records in order, one at a time.
It starts a record in the cycle after the later of the edge at which the record
entered the FIFO and the edge at which the previous record left it, but not in
the cycle after a write of ``AUDIT_SIZE``. In that
cycle it compares the record with the room between its own write offset and
the value ``AUDIT_TAIL`` held in the cycle before. The write offset is the end of the last record written, so
records still in flight take their room. A record that does not fit is
dropped and leaves the FIFO at the end of that cycle, and a later smaller
record can still fit. A record that fits sends one beat per cycle from that
cycle on and leaves the FIFO at the edge that ends the cycle of its last beat,
as long as ``aud_awready_i`` and ``aud_wready_i`` are high and fewer than 16
bursts wait for their responses. Otherwise its beats wait, and it leaves the
FIFO at the edge at which its last data beat is transferred, even when the
address of its last burst has not been taken yet. Each record is written as
INCR bursts of 16-byte beats (``awsize`` 4, ``awburst`` INCR, ``awcache``
0b0011, ``awprot`` 0, all write strobes set), split at the ring end and wherever a burst would cross a 4 KiB boundary. The
head moves past a record once every response of its bursts has come back
OKAY. Audit never stalls the order path. The master sustains one 32-byte
record every two cycles when ``aud_awready_i`` and ``aud_wready_i`` are high,
and issues address and data independently.

An error response (SLVERR or DECERR) halts the writer. ``AUDIT_CONTROL.error``
is set, the head stays at the start of the failed record, and that record,
every record whose responses are still outstanding, and every record taken
while halted are dropped. A write of ``AUDIT_CONTROL`` clears the error. Once
every outstanding response has arrived the writer starts again at the head,
so the host never reads a record that was not written whole.

``AUDIT_DROPS`` counts every record that was made and will never be behind the
head, whatever the cause, so the records the host reads plus ``AUDIT_DROPS``
equal the messages that ended while audit was enabled.

A reset drops ``aud_awvalid_o`` and ``aud_wvalid_o`` at once and abandons every
burst in flight, whose data may have been written in part. ``aud_bready_o`` is
low during the internal reset and high from the first cycle after it. The
memory side is expected to be reset with the gate, as AXI requires, and a write
response that arrives after the reset with no burst outstanding is taken and
ignored. The head is 0 after a reset, so the host never reads a cut record.

Register map
------------

Addresses are byte offsets. Reads of write-only registers return 0. An address
not listed returns SLVERR.

======= ================== ====== ============ ==================================================
offset  name               access reset        fields
======= ================== ====== ============ ==================================================
0x000   ID                 RO     0x50545231   "PTR1"
0x004   BUILD              RO     per build    [7:0] lanes, [15:8] sessions, [31:16] stream bits
0x008   SIZE0              RO     per build    [15:0] accounts, [31:16] instruments
0x00c   SIZE1              RO     per build    quote slots
0x010   STATUS             RO     0            [0] init done, [1] a kill active, [2] synchronized
                                               pin, [11:8] update queue level, [12] queue full
0x014   CONTROL            RW     0            [0] reject_locked
0x018   SESSION_ENABLE     RW     0            one bit per session
0x01c   SEQ_RESYNC         WO     0            one bit per session, 1 makes its expected
                                               sequence unknown
0x020   KILL               WO     0            [0] 1 kill, 0 unkill, [2:1] scope (0 all,
                                               1 session, 2 account), [15:8] session,
                                               [31:16] account
0x024   KILL_STATE         RO     0            [0] all-scope, [1] by pin, [2] by watchdog,
                                               [15:8] killed sessions
0x028   WATCHDOG_PERIOD    RW     0            cycles, 0 off
0x02c   HEARTBEAT          WO     0            any write restarts the watchdog
0x030   KILL_QUERY         RW     0            [15:0] account
0x034   KILL_QUERY_RESULT  RO     0            [0] that account is killed
0x040   TICK_THRESHOLD0    RW     0            class 0 threshold, classes 1 to 3 at
                                               0x048, 0x050, 0x058
0x044   TICK_SHIFT0        RW     0            [4:0] low shift, [12:8] high shift, classes 1
                                               to 3 at 0x04c, 0x054, 0x05c
0x080   STAGE_INDEX        RW     0            [15:0] table index
0x084   STAGE_DATA0..7     RW     0            staged words at 0x084 to 0x0a0
0x0a4   COMMIT             WO     0            [2:0] kind, SLVERR when the queue is full
0x0a8   UPDATES_APPLIED    RO     0            updates applied, wraps
0x100   AUDIT_CONTROL      RW     0            [0] enable, [1] error (read only, any
                                               write of the register clears it)
0x104   AUDIT_BASE_LOW     RW     0            ring base, 16-byte aligned
0x108   AUDIT_BASE_HIGH    RW     0
0x10c   AUDIT_SIZE         RW     0            ring bytes
0x110   AUDIT_HEAD         RO     0            byte offset, 0 after a write of AUDIT_SIZE
0x114   AUDIT_TAIL         RW     0            byte offset
0x118   AUDIT_DROPS        RO     0            records dropped, wraps
0x200   MSG_IN             RO     0            messages whose last beat was accepted
0x204   MSG_PASSED         RO     0            messages sent whole, without abort
0x208   MSG_DROPPED        RO     0            messages dropped whole
0x20c   MSG_ABORTED        RO     0            messages ended with the abort flag
0x210   ENTRY_IN           RO     0            entries judged
0x214   ENTRY_REJECTED     RO     0            entries rejected
0x218   NOTICES            RO     0            notices sent
0x21c   REPORTS_IN         RO     0            reports accepted in a packet of the right shape
                                               (a packet of another shape counts only in
                                               ``REPORTS_UNKNOWN``)
0x220   REPORTS_UNKNOWN    RO     0            reports for no slot or order, or malformed
0x224   FRAMING_ERRORS     RO     0            framing errors
0x228   STALL_CYCLES       RO     0            cycles with ``ing_tvalid_i`` high and
                                               ``ing_tready_o`` low
0x22c   KILLS_REFUSED      RO     0            ``KILL`` writes refused with SLVERR
0x230   LIMITS_REFUSED     RO     0            account commits refused for a long or short
                                               limit of ``2^31`` or more
0x234   FILLS_SATURATED    RO     0            fills that left a position at a bound
0x300   PEEK_ACCOUNT       RW     0            [15:0] account
0x304   PEEK_INSTRUMENT    RW     0            instrument id
0x308   PEEK_START         WO     0            any write starts a peek
0x30c   PEEK_STATUS        RO     0            [0] busy, [1] slot found
0x310   PEEK_HEADROOM_LOW  RO     0            account headroom, signed, low word
0x314   PEEK_HEADROOM_HIGH RO     0            high word
0x318   PEEK_NOTIONAL_LOW  RO     0            slot quote notional, low word
0x31c   PEEK_NOTIONAL_HIGH RO     0            high word
0x320   PEEK_OPEN_LOW      RO     0            slot open-order notional, low word
0x324   PEEK_OPEN_HIGH     RO     0            high word
0x328   PEEK_POSITION      RO     0            slot position, signed
0x32c   PEEK_LIVE          RO     0            [15:0] live bid quantity, [31:16] live ask
0x330   PEEK_OPEN_BUY      RO     0            open buy quantity
0x334   PEEK_OPEN_SELL     RO     0            open sell quantity
0x338   PEEK_VERSION       RO     0            live version
0x33c   PEEK_FLAGS         RO     0            [0] version closed
0x400   MD_RECORDS         RO     0            market-data records taken
0x404   MD_DROPS           RO     0            market-data records dropped for their
                                               instrument
0x408   MD_CLEARS          RO     0            host clears applied
0x40c   MD_REFERENCE       RO     0            entries rejected with REFERENCE
0x410   MD_PEEK_INSTRUMENT RW     0            [31:0] instrument id
0x414   MD_PEEK_START      WO     0            any write starts a market-data peek
0x418   MD_PEEK_STATUS     RO     0            [0] busy, [1] valid, [2] saturated
0x41c   MD_PEEK_PRICE      RO     0            price, signed
0x420   MD_PEEK_AGE        RO     0            [30:0] age
======= ================== ====== ============ ==================================================

The counters are 32 bits and wrap.

A peek reads one account's headroom and the slot of one account and
instrument. A write of ``PEEK_START`` with its W handshake at edge ``w`` sets
``PEEK_STATUS.busy`` at ``w``. The peek reads the report copy in the cycle that
ends at edge ``x``, which is ``w + 2``, or ``w + 3`` when a report reads it in
the cycle that ends at ``w + 2`` (see Ingress ready). At edge ``x + 2`` the
block loads the ``PEEK_*`` result registers and clears busy, so a read that
sees busy clear also sees the results. When no slot holds the key, ``found``
is clear and the slot fields read 0. A write of ``PEEK_START`` at or before the
edge at which busy clears is ignored and changes nothing. For example, a peek
started at edge 100 with no report beside it reads busy set at 101 to 104 and
clear from 105.

The slot fields show the slot as the entries of the beats accepted up to edge
``x − 6`` left it, with the changes made by the reports whose last beat was
accepted up to edge ``x − 12``, each acting as Execution reports says. The
headroom includes the same entries and the reports accepted up to
``x − 15``. The reports accepted at ``x − 14`` and ``x − 13`` may each be in
the headroom or not, but a later one only with the earlier. An update applied
at an edge from ``x − 12`` to ``x`` leaves the order of the whole result free,
and so does a message that is taken back (see Restore) when its last beat was
accepted at or before edge ``x`` and its last restore write comes at edge
``x − 11`` or later, because the headroom is defined only once the restore
ends. So a peek at a quiet point, with no message, report or restore in flight from the write
until busy clears, reads the account as it stands, and its headroom equals
the gross limit minus the sum, over the account's slots, of quote notional
plus open-order notional. For example, a fill accepted at edge 90 shows in
the slot fields of a peek whose read ends at edge 102 or later and in its
headroom from 105, and may already show in the headroom at 103 and 104. A
quote entry of a beat accepted at edge 96 shows in both from a read that ends
at 102.

The AXI4-Lite read and write channels are
independent, with one transaction of each outstanding. The readies are
registers that rise at the first edge after the internal reset ends, so a
request waiting from before is taken at the edge after that. From then on
``csr_arready_o`` is high whenever no read response waits, and ``csr_awready_o``
and ``csr_wready_o`` whenever no write response waits and that half of a write
is not already held. A master is expected to present the write address and data
together, and they are then taken at the same edge. When one comes first it is
held, and the write takes effect at the edge that takes the other, which is
the edge this document means by a write's W handshake. A read accepted in the
same cycle as a write to the same register returns the value before the write.

The fields below change at fixed edges after the events that move them. A
field that changes at edge ``x`` holds its new value from that edge on. A read
whose address is accepted at edge ``a`` returns the values held after edge
``a − 1``, and its data is on R from the cycle after ``a``, so the read shows a
change made at edge ``x`` when ``a ≥ x + 1``.

=================================== ===========================================================
field                               changes at
=================================== ===========================================================
``KILL_STATE`` [0], [1], [2],       ``k + 1`` for a kill set at edge ``k`` and ``u + 1`` for
[15:8], ``KILL_QUERY_RESULT``,      an unkill at edge ``u``, as Kill defines them. For the pin,
``STATUS`` [1], [2]                 ``k`` and ``u`` are the edges at which the second
                                    synchronizer flop rises and falls.
``KILL_QUERY_RESULT``               also the W handshake of a ``KILL_QUERY`` write
``STATUS`` [11:8], [12]             the W handshake of a ``COMMIT`` that is queued, and edge
                                    ``e`` of an update applied at ``e``
``UPDATES_APPLIED``                 edge ``e`` of an update applied at ``e``
``MSG_IN``, ``MSG_PASSED``,         edge ``t_last + 6`` of the message, where it is decided and
``MSG_DROPPED``, ``MSG_ABORTED``    its audit record is made, however long egress holds its
                                    beats. For a message ended by a framing error or an abort
                                    ``t_last`` is the edge of the revealing beat, and for an
                                    injected mass cancel the edge at which it enters.
``ENTRY_IN``, ``ENTRY_REJECTED``    edge ``t + 6`` for the entries judged in the beat accepted
                                    at ``t``
``NOTICES``                         the edge at which the notice's last beat is transferred
``REPORTS_IN``                      edge ``r + 1`` of a report whose last beat was accepted at
                                    ``r``
``REPORTS_UNKNOWN``                 edge ``r + 13`` for a report whose fields pass but whose
                                    key has no slot, and ``r + 5`` for every other report it
                                    counts (a quote report's side byte other than 0 or 1, an
                                    account or instrument out of range, a single-order report
                                    that finds no order, and a packet of the wrong shape, with
                                    ``r`` the edge of its ``tlast``)
``FRAMING_ERRORS``                  edge ``t_b + 1`` of the beat accepted at ``t_b`` that
                                    shows the error, and a framing error on the beat that
                                    reveals a kill abort counts as well
``STALL_CYCLES``                    edge ``e + 1`` for a stall in the cycle that ends at edge
                                    ``e``
``KILLS_REFUSED``                   the W handshake of a refused ``KILL`` write
``LIMITS_REFUSED``                  the W handshake of a refused account ``COMMIT``
``FILLS_SATURATED``                 edge ``r + 13`` of a saturating fill whose last beat was
                                    accepted at ``r``
``AUDIT_DROPS``                     edge ``t_last + 6`` for a record that finds the FIFO full,
                                    and the edge that ends its start cycle for a record that
                                    does not fit or is taken while the writer is halted. For
                                    an error response, the edge that takes it counts the record
                                    it failed, and every other record in flight counts at the
                                    edge that takes the response to its last burst.
``PEEK_STATUS`` [0]                 the W handshake ``w`` of a ``PEEK_START`` write that is not
                                    ignored, and edge ``x + 2`` when it clears, as the peek
                                    paragraphs above define them
``PEEK_*`` results                  edge ``x + 2``, with the values the peek paragraphs give
``MD_RECORDS``, ``MD_DROPS``        edge ``m + 1`` for a record accepted at edge ``m``
``MD_CLEARS``                       edge ``e + 1`` for a clear applied at edge ``e``
``MD_REFERENCE``                    edge ``t + 6``, with ``ENTRY_REJECTED``, for those of its
                                    entries whose reason is REFERENCE
``MD_PEEK_STATUS`` [0]              the W handshake ``w`` of an ``MD_PEEK_START`` write that is
                                    not ignored, and edge ``x + 2`` when it clears, as
                                    Market-data reference prices defines them
``MD_PEEK_*`` results               edge ``x + 2``
=================================== ===========================================================

For example, a ``KILL`` write taken at edge 100 shows in ``KILL_STATE`` to a
read accepted at edge 102 or later, and a read accepted at 101 returns the
state before it. A commit queued at the same edge as an update is applied
leaves the level as it was. An all-scope unkill that the watchdog sets again at
the same edge (see Kill) changes no kill field. A neutralize-mode message whose last
beat is accepted at edge 200 counts in ``MSG_PASSED`` for a read accepted at
207 or later, although its last beat leaves egress at 212 at the earliest, and
a quote fill accepted at 300 for a key with no slot counts in
``REPORTS_UNKNOWN`` for a read accepted at 314 or later.

Requests that meet
------------------

================================== ===============================================================
meeting                            outcome
================================== ===============================================================
two lanes of one beat on one slot  judged in lane order, the later lane sees the earlier's outcome
entries of consecutive beats on    judged in message order, exactly as if serial
one slot
a report and an entry on one slot  the report is ordered by the rule in Execution reports
a single-order report and an order by the rules in Execution reports
message of its client id
two single orders of one client id by the in-flight rule in Execution reports
close together
two reports on one slot            applied in arrival order
a report and a restore on one slot by the rule in Restore
an update and a message            by the marker rule in Updates
a commit and a full queue          SLVERR, nothing queued
a kill and a message in flight     by the rules in Kill
kill pin and all-scope unkill      the pin wins
heartbeat and watchdog expiry in   the heartbeat wins and no kill is set
one cycle
read and write of one register in  the read returns the value before the write
one cycle
direct register write during a     by the rule in Updates, either value for
message                            beats accepted from ``w − 2`` to ``w + 1``
audit record and a full ring       the record is dropped and counted
or FIFO
audit error response and records   those records are dropped and counted and the head
in flight                          stays, by the rules in Audit
instrument update and reads of its the update applies at its marker, the write waits
bank                               by the store rule in Updates
notice backlog                     ingress ready drops, by the rule in Ingress ready
market-data record and an entry    by the visibility rule in Market-data reference prices, so
on one instrument                  the record is seen from the beat after the one at its edge
market-data clear and records in   records accepted up to edge ``e + 1`` are erased
flight
market-data peek and a lane read   the peek waits for a cycle in which lane 0 reads nothing
================================== ===============================================================
