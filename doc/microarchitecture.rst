Microarchitecture
=================

Every order message goes through one check pipeline that never waits. A beat
accepted at the ingress moves one stage per cycle, collects the table data and
check results it needs, and is written into the egress buffer with its verdict.
The buffer then sends it exactly ``L`` cycles after it arrived (neutralize
mode), or holds the whole message until its last beat is judged and sends it
``M`` cycles after that (reject-message mode). Nothing upstream of the buffer
ever stalls, so latency does not depend on what the tables contain.

Units
-----

=========== ====================================================================
unit        job
=========== ====================================================================
ptr_ing     Framer. Checks type, length, session and sequence at the header,
            finds framing errors, stamps the start-of-frame time, cuts beats
            into lanes, attaches update markers, injects kill mass cancels.
ptr_ref     Instrument table, one read per lane per cycle.
ptr_lane    Static entry checks and the two-stage notional multiply, one per
            lane.
ptr_slot    Quote-slot hash table, forwarding, write queues and undo log.
ptr_acct    Account records, the headroom loop and the select stage.
ptr_dec     Verdicts, egress buffer, in-place rewrite, drops and notices.
ptr_csr     AXI4-Lite register file, staging registers and the update queue.
ptr_kill    Kill state by scope, watchdog and mass-cancel requests.
ptr_thr     Session and account token buckets.
ptr_ord     Open single-order table.
ptr_xrp     Execution-report path.
ptr_aud     Audit records, host ring writer and statistics counters.
=========== ====================================================================

The library in ``rtl/lib`` holds the RAM wrappers, the synchronizers, the FIFO,
the pipeline delay, and the multiplier with its carry-save adder tree. Checker modules with the concurrent
assertions sit in ``rtl/chk`` and are bound to the units.

Check pipeline
--------------

Edge 0 is the ingress handshake of a beat, and cycle ``n`` runs from edge
``n − 1`` to edge ``n``. A signal named with ``_sN`` belongs to the beat in
cycle ``N``.

===== ========= ==================================================================
cycle stage     work
===== ========= ==================================================================
1     ingest    Ingress register and message context. RAM addresses for the
                instrument, slot and account. First multiply stage
                (``price × quantity``), kept in carry-save form.
2     lookup    RAM data. Second multiply stage (times the contract multiplier),
                still in carry-save form. Slot tag match and way choice.
3     resolve   The notional add, folded into the maximum-notional compare, and
                the static checks and their reason. Forwarded slot values. Each
                lane's delta for both outcomes and the corrections for the
                previous beat's decision vectors.
4     sum       Outcome sums of the beat with same-slot chaining.
5     select    Headroom loop, entry verdicts, slot writes issued, message
                verdict, registered at edge 5.
6     out       Verdict and beat reach the decision unit. A held message that
                passed can leave at edge ``t_last + 6``.
===== ========= ==================================================================

The beat travels as one packed struct (``beat_t``) that holds the message
context, per-lane entry flags and the raw data. The top level delays it with a
plain register chain, and each unit adds what it computes in its own stage.

M is 6 with no spare cycle. The decision unit therefore drives the egress
from the cycle-6 registers, or from a first beat read ahead from the buffer,
and never adds a register between the select stage and the egress port.

L is 12. That leaves room behind the select stage for every message-level
verdict, including a small-build single order whose entry arrives in the beat
after its header. A rejection revealed more than ``L − 6`` cycles after the
first beat can no longer drop the message, so the beat that reveals it is sent
as the last with the abort flag.

Tables and memories
-------------------

ASAP7 has single-port SRAM macros and small register files, and no dual-port
SRAM. The RAM wrappers present the ports the logic needs and build them from
copies and banks. Arrays of 4,096 bits or fewer stay in flops.

============ ================================ ===================================================
table        needs per cycle                  organization
============ ================================ ===================================================
instrument   one read per lane, updates       Two dual-port copies in the large build, one copy
                                              in the small build. Each read port is its own copy,
                                              split into banks, and each bank holds one pending
                                              write that drains when its bank is not read. Reads
                                              of a pending row see the new data. Updates wait in
                                              an 8-entry FIFO whose head is offered to every copy
                                              that still needs it.
account      one read per message             Records in two single-port copies read by cycle
                                              parity, so the other copy is free for a write, with
                                              a 16-entry pending store. Headroom in flops.
slot         one read and write per lane,     Banked by set index, one copy of the lane fields
             one report read-modify-write     per lane and one of whole records for reports,
                                              each way a pair of single-port RAMs (quote part,
                                              holding part). One write pool in flops, shared by
                                              every copy and bank (see Quote-slot storage).
order        one read per order message       4 banks by set, each of 4 single-port way RAMs
                                              with a 16-entry write queue that drains when the
                                              bank is not read. Reads see the queue laid over.
egress       one write and one read           16 KiB of single-port banks.
============ ================================ ===================================================

We keep every copy in single-port macros because the kit's two-port register
files are too small: lane copies built from them would need several hundred
macros in the small build alone.

Updates
-------

A host update is staged in the register file and queued by a commit. The framer
pops the oldest eligible update at an edge between messages and sends it down
the pipeline as a marker, aligned with the first beat accepted at that edge.
Each table unit applies the marker when it reaches the unit's own stage, and
compares its address with every later read until the write has landed in every
copy, so the message behind the marker and every later one see the new row,
and none before it does.

Quote slots and the headroom loop
---------------------------------

A quote slot is found by a hash of account and instrument into a set of four
ways. Every lane reads its own copy of the table at ingest, and the lookup
stage matches the key against the row and against the slots that the four
beats ahead have claimed, so a key that is still on its way to the table is
found too, and picks a way. A key that finds its set full is rejected with
CAPACITY. The resolve stage lays the writes of the beats three and four ahead
over the RAM data, so the loop sees every slot settled up to beat n-3. Once
the loop has decided, the write stage builds each new slot record and sends it
to every copy, where a per-bank queue holds it until the bank has a cycle
without a read.

Headroom is the gross limit minus account exposure, a signed 64-bit value per
account, kept in flops. An entry's accept delta is its notional minus the
slot's quote notional at that point in message order. Its reject delta in
neutralize mode is minus the slot's notional, because a rejected entry leaves
a zero-quantity quote behind.

The sum stage builds the outcome sums of the beat with same-slot chaining, so a
later lane on the same slot is measured against the earlier lane's result under
each outcome. The select stage walks the lanes in order. A lane is accepted
when it passed its static checks and its own corrected headroom covers the sum
that stops at that lane. The corrected headroom of a lane holds only the
corrections for slots replaced by that lane or an earlier one, so a correction
earned by a later lane can never make an earlier entry fit. Corrections and
report credits enter in carry-save form, which keeps one carry-propagate
subtract in the loop.

The long and short checks depend on the decisions of the two beats before, so
the resolve stage computes them for every outcome of those beats on the slot,
and the select stage picks the result with the actual decisions.

The loop sits in ptr_slot for now, next to the slot state it needs, and its
verdicts join the account unit's at cycle 6. A beat that the account unit
rejects at select (a fence, an open-order reason or a full order set) is
squashed: its lanes are not judged and it writes nothing. A gross-limit update
reaches the loop as a credit of the difference between the new and old limits.

Quote-slot storage
------------------

The table is kept in ``LaneCount + 1`` copies: one per lane, holding the lane
fields (``slot_lane_view_t``), and one report copy holding whole records
(``slot_record_t``). Every copy takes every write. Each copy is split into
``SlotBankCount`` banks by the low set bits, so a bank holds ``rows = sets /
banks`` rows (1,024 large, 512 small). Each bank has four ways, and each way
is two single-port RAMs, one for the quote part (valid, key and the quote
fields the copy keeps) and one for the holding part, so a write of one part
never needs the other and never reads before it writes.

=================== ===================================== ============= ==========
structure           size                                  large         small
=================== ===================================== ============= ==========
lane copy RAM       copies × banks × ways × 2 RAMs of     4×16×4×2,     1×4×4×2,
                    ``rows`` words (quote, holding part)  121 + 160 b   115 + 160 b
report copy RAM     banks × ways × 2 RAMs of ``rows``     16×4×2,       4×4×2,
                    words                                 234 + 160 b   228 + 160 b
write pool          ``PoolDepth`` entries of set, way,    72 × 417 b    30 × 405 b
                    parts, whole record, pending bit per
                    copy
reservation line    ``WriteDelay × LaneCount`` read flags 20 b          5 b
drain pointers      one per bank, ``log2 PoolDepth`` b    16 × 7 b      4 × 5 b
=================== ===================================== ============= ==========

Write pool. The writes wait in one pool of ``PoolDepth`` entries shared by
every bank and every copy, so a write's payload is stored once. An entry holds
the slot (set and way), the parts written, the whole record and one pending
bit per copy, and it is live while any pending bit is set. There is no
shifting: an entry stays at its index from the write that opens it until the
last copy has drained it.

Merge rule. In a cycle the writes are taken in port order: ``write_i`` lanes 0
up, then ``report_write_i``, then ``restore_i`` lanes 0 up. A write to slot
(set, way) goes into the live entry of that slot if there is one, else into
the entry that an earlier write of the same cycle opened for the slot, else it
opens a new entry at the lowest index that was not live after the previous
edge (several new entries of one cycle take the free indices in port order).
It copies the parts it names (valid and key go with the quote part) into the
entry's record, adds them to the entry's parts and sets every pending bit, so
a later port wins on the parts it writes, and a restore of the quote part over
a queued whole record keeps the queued holding part. A slot therefore has at
most one live entry, and the latest value of each part of a slot is in its
live entry when the entry names that part and in every copy's RAM otherwise.
Writes to one slot merge however often they come, so every entry on one slot
uses one entry.

Drain rule. A copy is free for a bank in a cycle in which it does not read
that bank: a lane copy is read only by its lane at ingest, the report copy only
by ``report_read_valid_i``. Each bank has a drain pointer. In each cycle after
init each bank takes the first entry, in index order from its pointer and
wrapping, that is live, lies in the bank and is pending in a copy that is free
for the bank. Every free copy with that pending bit writes the parts the entry
names into the two RAMs of the entry's way and clears its bit (a write merged
in the same cycle sets it again), and the pointer moves to the next index. A
bank thus drains one entry per cycle into all its free copies at once; the
rotating pointer keeps a slot rewritten in every cycle from starving the others
of its bank.

Reads. A read of set ``s`` in cycle ``k`` reads the four ways of both parts at
edge ``k`` and returns in cycle ``k + 1`` that row with the pool after edge
``k`` laid over: for each way, the parts named by the live entry of
(``s``, way). The copy being read cannot drain that bank in cycle ``k``, so
everything it has not drained is still live after edge ``k``, and the pool
after edge ``k`` holds the writes of cycle ``k`` too. A read made while init
runs returns zero. So a report read in cycle ``k`` sees every write taken at
edge ``k`` or before, whichever port it came through, and the report path
picks its read edge by that rule.

Reservations and occupancy. A lane that reads at ingest (cycle 1) writes, if
at all, one slot of the same set at the write stage, ``WriteDelay = 5`` cycles
later. Its read reserves one pool entry from the edge that ends the read cycle
through the four edges after it, and at the next edge the reservation is
replaced by the write (which opens at most one entry) or lapses. The occupancy
``O`` after an edge is the live entries plus the reservations, the lane reads
of that cycle and the four before. An order write never raises ``O``; lane
reads, report writes and restore writes do, and every drain that clears an
entry's last pending bit and every reservation that lapses lowers it.

Hold condition. ``store_hold_o`` is high in the cycle after edge ``e`` exactly
when ``O`` after edge ``e`` is above ``HoldMark``, and ``store_low_o`` (room for
the restore path) is its inverse. Both are decoded from registers. The ingress
registers the hold, so the lane reads of two more beats can follow after the
pool passes the mark, and the undo walk, which reads a row while
``store_low_o`` is high and writes it a cycle later, can add two more rows.

=============== ================================================== ========= =======
constant        value and bound                                    large     small
=============== ================================================== ========= =======
``HoldMark``    ``(WriteDelay + 4) × LaneCount + 8``: the          44        17
                reservations of five beats plus ``4 × LaneCount +
                8`` live entries, so every entry on one slot (``5 ×
                LaneCount + 1``) and four slots in one bank read in
                every cycle by every lane (``5 × LaneCount + 4``)
                never hold. A bank its lanes read in every cycle
                never drains in their copies, so up to ``4 ×
                LaneCount + 8`` distinct slots written in it (12
                small, 24 large) never hold, and random full load
                (at most 7 live large, 5 small in latency_full_load)
                has room
``PoolDepth``   ``HoldMark + 5 × LaneCount + 8``. When ``O`` first 72        30
                passes the mark it can grow by ``2 × LaneCount +
                1`` at that edge, ``2 × LaneCount + 1`` at the next
                and ``LaneCount + 1`` at the one after (two more
                beats' reads, two restore rows, three report
                writes), so ``O`` stays below ``HoldMark + 5 ×
                LaneCount + 4``. The last 5 entries cover report
                writes while the pool is above the mark.
=============== ================================================== ========= =======

The report room rests on the report path's rate: it writes at most once in two
cycles, and, peeks aside, reads at most once in two cycles, so above the mark
(where the lanes no longer read) every bank has a cycle free in every copy at
least once in two cycles and drains at least as fast as reports write. Each
peek read above the mark can cost one entry of that room. The checker asserts
that the pool never overflows.

Reset and init. The reset empties the pool, clears the reservation line and
the drain pointers and restarts the init engine, so every queued write is
dropped and ``O`` is zero. The init engine clears every row of both RAMs of
every way of every bank of every copy at once, one row per cycle, in ``rows``
cycles (1,024 large, 512 small), well inside the bounds of Clock, reset and
initialization. No read, write or drain happens during init except reads,
which return zero, so a read in the first cycle after the reset ends sees an
empty table, as does every read after init.

Checks. The bound checkers assert that an opened entry always finds a free
index, that a slot never has two live entries, that every write lands in
exactly one entry, that an order write of lane ``l`` to set ``s`` follows a
read of ``s`` by lane ``l`` exactly ``WriteDelay`` cycles before, that drain
pointers stay in range, that drains go only into free copies and never during
init, and that no write comes during init.

Restore
-------

Every beat that writes quote slots appends one row to the undo log, holding
the previous record of each slot it writes. The log is a ring deep enough for
four of the longest messages. When a message has to be taken back (a reject-mode
mass quote with a rejected entry, or a mass quote with a framing error after
its first beat), its rows are replayed newest first, one row per cycle, so
each slot ends with the record it had before the message. The message's whole
charge goes back to headroom through the loop's credit port. Later messages
of the same account that start within the fence are rejected before their
first select stage and change nothing. A replay that is not done four cycles
before its fence ends holds the ingress until it is.
