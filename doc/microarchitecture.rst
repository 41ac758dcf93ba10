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
ptr_ord     Open single-order table, its report lookups and the replace
            hand-over.
ptr_xrp     Execution-report framing and parsing.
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
             one report read-modify-write     per lane and one for reports, each draining its
                                              own write queue.
order        one read per order message, one  4 banks by set, each with a copy for order
             read and write per report        messages and one for reports, each of 4
                                              single-port way RAMs. A 16-entry write queue per
                                              bank is drained by each copy when it is not read.
                                              Reads see the queue laid over.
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

Open orders and reports
-----------------------

An open order holds its key, instrument, side and open quantity, the unit
notional ``|price| × multiplier`` and the open notional. With the unit notional
a fill is priced by one multiply with the quantity, and with the open notional
a replace hands over what it takes out without any multiply in the lookup.
Reports read only the unit notional and order messages only the open notional,
so the report copy leaves out the open notional and the order copy the unit
notional, which saves about a third of the table's RAM.

An order message reads the order copy of its bank at ingest. The lookup stage
matches the key in the four ways, and each stage up to the sum stage folds in
the table writes of its own cycle, the commits of decided orders and the
report updates. The reasons and the full-set flag are registered at edge 4,
because they feed the squash of the headroom loop. The order at the select
stage is still undecided then, and a replace's hand-over in cycle 3 cannot see
the two orders ahead of it, so those count by the conservative rules of the
specification. In the small build the header's view is kept and follows every
write until the entry beat arrives, which takes its way and hand-over from it.

The report parser (ptr_xrp) checks each packet's shape and assembles the
32-byte report. In the large build the ready drops for one cycle after every
beat, which spaces reports two cycles apart as the two beats of the small build
do. A single-order report (ptr_ord_report) reads the report copy at ``r + 1``, matches at
``r + 2``, and at ``r + 3`` settles the order with that cycle's writes folded in
and splits the open quantity into what leaves and what stays. Both products
with the unit notional are built in carry-save form there and added at
``r + 4``, so the slot path's report and the rewritten order are both
registered at edge ``r + 4``. A quote report waits in a four-stage delay line,
so the slot path gets every report in the cycle that ends at ``r + 5``. A
replace that meets a report of its order in stages 2 to 5 of the report path
would take over an order the report is still changing, so it is rejected.

Each bank queues a write once, and each copy drains it through its own pointer
in the cycles that copy is not read. An entry is free when both copies have
passed it, and it is laid over reads while no younger entry names the same row
and way. The hold level of 7 leaves room for what can still arrive. Beats
accepted up to the edge after the hold commit up to seven writes, reports add
four more in those cycles while their reads leave the report copy three drains,
and after that a report's write can meet the next report's read, which is one
more. That is 9 entries above the hold level, so 16 in all.
