Barometer-PTR top-level test plan
=================================

The top-level testbench drives ``ptr_top`` through its ports only and judges
it against a serial reference model of the interface specification. Every
expected value comes from that model or from the test itself, which works its
expectations out from the specification by hand. No test reads a signal inside
the design.

Testbench
---------

The top module ``ptr_tb`` instantiates the gate, a 320 MHz clock and the
behavioral models of the outside world. It counts rising edges of ``clk_i``
from time zero. At each edge it samples the ports and calls the reference
model in a fixed order (tick, kill pin, register read, register write,
ingress beat, report beat) and then the scoreboard for ingress, egress and
notices. The kill pin goes to the model at every edge, so it can follow the
two synchronizer flops and predict the pin bits of ``STATUS`` and
``KILL_STATE``. The test
is chosen at run time with ``+TEST=<name>`` and runs on a fixed seed. A test
prints ``TEST PASSED`` as its last line only when the scoreboard, the
register checks and its own checks found no error, and otherwise ends with
``$fatal``.

================= ================================================================
model             behaviour
================= ================================================================
trading engine    builds headers, quote and order entries, cancels and mass cancels,
                  packs them into beats and drives the ingress with chosen gaps inside
                  and between messages, or at full load; it can build short, long and
                  bad-``tkeep`` framing errors on any beat
egress TCP engine ``egr_tready_i`` held high or random with a chosen probability; it
                  discards aborted messages and keeps the accepted byte stream
notice sink       ``ntc_tready_i`` high or random, keeps every notice
exchange          acks, partial fills, cancels and exchange rejects against the live
                  quote versions and open orders it saw on egress, cancel reports for
                  every cancel and mass cancel it receives, each report in the build's
                  packing (two 128-bit beats small, one beat with bytes 0 to 31 large)
                  after a random delay, held while ``rpt_tready_o`` is low
host              AXI4-Lite master with independent read and write channels (address
                  and data presented together), staging and commit of instrument,
                  account and throttle updates, kill, unkill, tick classes and
                  session enables, and peeks of one account and slot
audit memory      AXI4 slave on the audit write channels, checks INCR 16-byte bursts,
                  ``wlast``, bursts inside the ring and none across 4 KB; it can take
                  write data before its address, or hold ``wready`` low
market-data       records queued back to back as ``md_tready_o`` allows, records placed
handler           at an exact edge (the test fails when the port is not ready there),
                  and random bursts with clear flags, other flag bits and instruments
                  past the table
time source       ``tod_ns_i`` advancing by 3 or 4 ns per cycle (25 ns every 8 cycles),
                  with steps forward and back
control           ``rst_ni`` asserted between edges at any cycle and released at an
                  edge, and the kill pin
================= ================================================================

Checks made in every test
-------------------------

* Egress and notices are compared with the model cycle by cycle: every byte,
  ``tkeep``, ``tlast`` and ``tuser``, no beat before its due edge and no beat
  late when the receiver was ready.
* Every AXI4-Lite write response and every read whose value the model knows is
  compared with the model.
* While ``rst_ni`` is low, and at the two edges after it rises, every output
  valid and ready must be low. After that, no valid or ready may be unknown.
* The testbench measures L for neutralize-mode messages and M for reject-mode
  messages whenever the conditions of the specification's Latency section hold,
  and fails the test if a measurement differs from 12 or 6. It also counts
  ingress stall cycles after init and prints all three figures.
* Once the traffic has drained, ``ENTRY_IN``, ``ENTRY_REJECTED``,
  ``REPORTS_IN`` and ``REPORTS_UNKNOWN`` are read and compared with the
  model's counts, after kills too. The large build counts several entries per
  cycle, so a lost increment shows here. Any other counter that a test reads
  at a quiet point is compared as well, and ``MSG_IN`` and ``MSG_PASSED``
  count the injected mass cancels.
* The model steps the audit record FIFO and its writer at every edge from the
  audit port, so it knows which records are dropped (a full FIFO, too little
  room before the tail, an error response) and where each written record
  starts. When the audit ring is enabled, the host takes the records from
  tail to head, and each must be the model's next written record, every byte
  and the time too. Every burst address and length is compared with the
  model's. While both readies stay high after a record starts, each of its
  beats must go in its own cycle. ``AUDIT_HEAD`` and ``AUDIT_CONTROL.error``
  are compared whenever they are read after the writer has been still for 8
  edges. Every counter and ``AUDIT_DROPS`` is compared exactly at every read,
  at the edges the specification gives, once the events it may count are
  known, and ``AUDIT_DROPS`` again at the end. At the end of the test the
  testbench waits for the events of any read still open. A read that has
  returned a value and still cannot be judged then, or when a reset comes,
  fails the test.
* ``rpt_tready_o`` is compared with the rule of the build at every edge after
  init: high in the small build, and in the large build low exactly in the
  cycle after an edge that took a report beat.
* At the end of every test, and at the quiet points a test chooses, the
  exposure invariant is checked through peeks. For every account the test
  named, every slot key its messages named or the model holds is peeked, and
  the headroom read must equal the gross limit less the sum of quote notional
  plus open-order notional over the slots found. Both the headroom and that
  sum must equal the model's. A quiet point has no open message, no report
  waiting, no fence running and no ingress or report beat for 32 edges. A
  block that does not answer peeks fails the check.
* Ingress ready is compared with the holds of the specification at every
  edge. The model counts the notices waiting from ``t_last + 6``, and ready
  must be low after 24 of them. It also steps the quote-slot write pool edge
  by edge from the lane reads, the entry, report and restore writes and the
  report copy reads of reports and peeks, and ready must be low exactly when
  the pool count is above ``9 × LaneCount + 8``. The pool check runs through
  reports, peeks and restores, and pauses only for 16 edges after a reset.
  The model knows which peek starts are ignored, so a peek start does not
  pause it. The other holds (open-order queues, mass cancels, restore,
  restore list, instrument store) are stepped the same way. Ready must be
  low in a cycle where some hold is certain and high where none can apply.
  The egress path is counted from the beats taken, the beats transferred,
  the dropped beats at their due edges and the beats that the framer
  discards at ``t + L``, so the egress hold and the pause of mass-cancel
  injection are checked to the edge.
* A watchdog fails the test when it runs past its cycle budget.

What the model does not predict
-------------------------------

The model is serial and judges every message exactly. It predicts ingress
ready cycle by cycle, including every hold of the specification's section
"Ingress ready", the restore list and its writes, the mass-cancel groups and
the write pool with report, peek and restore traffic. Kill aborts, the
framer's zero-keep beat, their notices, the edge at which an unkill reaches
new messages and the audit FIFO are exact, and so are the kill, status and
update-queue fields of every register read, which follow each change one
edge later. A few cases remain where the specification gives a bound or a
free order rather than an edge. The tests either stay clear of them or check
them in their own way, and the log counts every prediction that was not
exact.

* A peek is not compared when an update comes within twelve edges of its
  read of the report copy, or a take-back is being restored then, because
  the specification leaves its order free. Its headroom is accepted with or without the reports
  accepted 13 and 14 edges before that read, in order. A peek whose
  ``PEEK_ACCOUNT`` or ``PEEK_INSTRUMENT`` is written at ``w + 2``, while its
  read waits behind a report's until ``w + 3``, is not compared either,
  because the specification does not say whether a peek takes its key at
  the start or at that read. Every other peek result, and
  ``PEEK_STATUS.busy``, is compared at every read.
* A direct register written at edge ``w`` may reach the beats accepted from
  ``w − 2`` to ``w + 1`` or not. The model applies it from edge ``w + 2``.
  ``reg_order_entries`` and ``reg_order_headers`` run a case again with the
  write applied from ``w − 2`` when the model disagrees, so they accept either
  order. The soaks keep every beat out of that window. ``soak`` writes direct
  registers only between messages, and ``soak_wide`` writes them inside a
  message with its remaining beats held back until the write has answered.
  Both fail when a beat is accepted from two edges before a write until it
  has answered.

Tests
-----

Both builds run every test unless the table names one. Tests that fail today
are listed, each with its reason, in the known-failures list next to the test
list.

================================ ====== ============================================== ===========================================
test                             build  checks                                         cover points
================================ ====== ============================================== ===========================================
neutralize_basic                        mass quotes, a new order, a replace, a cancel, neutralized entry, dropped single order,
                                        a cancel of an unknown id and a mass cancel    UNKNOWN_ID, every session
                                        end to end in neutralize mode
reject_basic                            the same flow in reject-message mode           ENTRY drop of a mass quote and of an order
lane_checks                             every entry check with its first-failing       collar at the band and one past, tick tiers
                                        reason, in both modes                          at the threshold, quantity and notional at
                                                                                       the maximum and one past, restricted,
                                                                                       unknown and unconfigured instruments,
                                                                                       negative prices, absent sides unchecked
locked_quotes                           locked quotes with and without                 LOCKED, CROSSED still first
                                        ``CONTROL.reject_locked``
update_during_long                      an instrument update committed during a        update applied at the next boundary
                                        256-entry message applies from the next
                                        message on
updates_back_to_back_quotes      large  commits during back-to-back one-beat mass      no SLVERR, ``UPDATES_APPLIED`` matches
                                        quotes
egress_backpressure                     valid traffic under random egress ready        egress stream equal to the ingress stream
framing_errors                          short, long and bad ``tkeep`` on the first     drop at ``L - 6``, abort at ``L - 5``,
                                        beat, the second beat and on both sides of     ``FRAMING_ERRORS``, FENCE behind every
                                        the drop-or-abort boundary, in both modes,     framing error after the first beat, FENCE
                                        then a framing error in a fenced message       kept over a later framing error, no fence
                                                                                       set by a fenced message
session_sequence                        disabled and unknown sessions, gap, duplicate, TYPE, LENGTH and ACCOUNT updating or not
                                        behind, resync and wrap-around                 updating the expected sequence
reset_mid_traffic                       reset between edges in mid-traffic, then a     held AXI4-Lite request, SESSION after reset,
                                        register read, a write and a beat in the       recovery
                                        first cycle after ``rst_ni`` rises
commit_after_reset                      commits accepted during init are applied       queue level during init, ``UPDATES_APPLIED``
                                        after it
reject_queue_behind_long                a one-beat reject-mode message behind a        order kept, M exact on a free egress
                                        256-entry one
latency_full_load                       random mixed traffic at full load, egress      L and M exact, zero stall
                                        ready high, order client ids drawn at random
                                        so that orders spread over every open-order
                                        set and bank
mq_hot_instrument                       256-entry mass quotes on one slot at full      zero stall
                                        load
random_traffic                          long random run with gaps, modes, limits,      every report accepted, every audit record
                                        updates, egress ready and reports
same_instrument_twice                   one instrument twice in a beat, the second     lane order within a beat
                                        entry fitting only when the first is rejected
shared_slots_headroom_edge              slots shared by consecutive beats and          headroom at exactly zero
                                        messages at the headroom edge
long_limit_back_to_back_orders   large  two buy orders of 60 against a long limit of   LONG and SHORT at the limit and one past,
                                        100 in consecutive cycles                      no fence behind a dropped single order
reject_doom_first_last                  a reject-mode entry rejection in the first     FENCE at ``d + F`` and not at ``d + F + 1``,
                                        and in the last beat, with messages behind     another account not fenced
full_set                                more quote keys than slots, every verdict      CAPACITY exactly for the keys past the
                                        checked by the scoreboard and the CAPACITY     fourth of their set, at least the excess
                                        count recomputed from the slot-set hash        over the slot count
order_entry_late                 small  a new order whose entry arrives 30 cycles      abort with no state change, FENCE behind
                                        after its header                               the abort, reject-mode drop with no fence
fill_during_doom                        a fill for the quote that an undecided         position moved, old quote back whole,
                                        reject-mode message replaced, then orders and  LONG and GROSS one past the edge
                                        quotes at the long and gross edges
credits_during_messages                 fills of account A during messages of A, B     credits kept across a restore, headroom
                                        and A, and during a dropped 256-entry          equal to the model's at the GROSS edge
                                        reject-mode message of A
order_set_full                          five new orders whose keys fall in one         CAPACITY for the fifth order and again
                                        open-order set by the specification's hash,    after the duplicates, DUPLICATE, room in
                                        duplicates of the first four, a replace and    the next set
                                        an order in the next set, in both modes
slot_set_full                           five one-entry mass quotes whose keys          CAPACITY neutralized and dropped with
                                        (account, instrument) fall in one quote-slot   ENTRY, no way taken by a rejected key,
                                        set by the specification's hash, requotes of   account bits reversed into the set, room
                                        the first four and the fifth, and the fifth    in the next set
                                        account in the next set, in both modes
kill_mid_message                        a host kill of each scope in each mode while   abort of the open message, KILL from
                                        the engine pauses inside a message of the      ``k + 4`` by scope, one mass cancel per
                                        killed account, then unkill                    affected session by ``k + 8 + S + L + 4``
kill_pin                                the pin raised inside a cycle, messages        first killed start at ``k + 4``, pin over
                                        starting at ``k + 3`` and ``k + 4``, an        all-scope unkill, pin bits of ``STATUS``
                                        all-scope unkill while the pin is high         and ``KILL_STATE``
watchdog_expiry                         heartbeats inside the period across a 5 ms     no kill on a time step, expiry, watchdog
                                        time step, then none, with steps both ways     bit, period 0 turns it off
unkill                                  starts at ``k + 3`` and ``k + 4`` of a host    first killed start at ``k + 4``, one
                                        kill, session and account kills side by side,  scope's unkill leaves the other,
                                        the unkill of each scope, the pin against      ``KILL_QUERY_RESULT``
                                        unkill
kill_during_hold                        a whole reject-mode message held by a stalled  the held message still sent, the open one
                                        egress at the kill, and one still open at it   never sent
kill_during_restore                     a kill right after a reject-mode message is    headroom back whole, GROSS one past the
                                        dropped for its last entry                     limit after unkill
kill_reports_busy                       kill and unkill while reports stream           every report accepted
throttle_window_boundary                a 4-entry message exactly 5,000 cycles         last token in its own start-of-frame cycle
                                        (15,625 ns) after a 256-entry one that emptied passes, one cycle earlier THROTTLE, a
                                        its bucket, and one cycle earlier on another   refused message takes nothing
                                        account
throttle_session_and_account            one message spends a session and an account    THROTTLE from either bucket and from the
                                        bucket, then message and entry buckets of      message bucket, buckets turned off
                                        either kind run out
throttle_256_entries                    256-entry messages against entry rates of 256  level exactly the count, one past it
                                        and 255
throttle_time_step                      steps of −1 ms and +10 ms, then small steps    no refill backwards, level capped at one
                                        both ways during traffic                       millisecond's worth
throttle_full_load                      random traffic at full load against small      THROTTLE decisions under backpressure
                                        buckets, random egress ready, forward steps
audit_sustained                         full load of messages of two beats or more,    no drop and zero stall, then drops counted
                                        master always ready, then one-beat messages    exactly
audit_backpressure                      master never ready, then ready at random, at   drops counted, zero stall, L and M kept
                                        full load
audit_ring_wrap                         a 256-byte ring emptied by the host at random  bursts split at the ring end, records
                                        while records of 32, 48 and 64 bytes are       dropped on a full ring
                                        written
audit_time_step                         time steps forward and back during traffic     every time stamp the start-of-frame time
audit_reset_outstanding                 reset with a burst outstanding, then a         ``AUDIT_HEAD`` and ``AUDIT_DROPS`` 0, no
                                        register read and write in the first cycle     burst while audit is off, a fresh ring
                                        after ``rst_ni`` rises
notices_keep_pace                       every message rejected at full load: header    zero stall, one notice per message
                                        rejects, dropped orders, mass quotes with
                                        every entry rejected, in both modes
kill_throttle_smoke                     three mass cancels against a bucket of two     THROTTLE, KILL by account and by pin,
                                        messages, an account kill, the kill pin and    mass cancels on egress
                                        an unkill, with the ingress idle at each kill
bank_hammer                             two passes of 16-entry mass quotes of 32       slot write queue full, GROSS against every
                                        accounts at full load, every entry in one      earlier write, stall observed
                                        slot bank and on its own slot
restore_bank_concentrated               a doomed reject-mode 256-entry message in one  ingress held only by the bank and by the
                                        bank, then other accounts at full load in      restore, from inside the fence until the
                                        other banks                                    replay is done
write_queue_full                        96 new orders in one open-order bank, then     order queue hold (large build), slot queue
                                        four 256-entry messages in one slot bank       hold
undo_log_full                           five doomed 256-entry reject-mode messages of  rows of several messages in the log, every
                                        five accounts back to back, then traffic       restore exact
fill_at_every_offset                    a fill for the replaced version at each        credit only from ``r + 9`` on, in-flight at
                                        offset from -4 to 12 between the report and a  ``r + 7`` and ``r + 8``, conservative fill
                                        doomed reject-mode requote, then a fill of     rule before, the restored quote live again
                                        the restored version, each case peeked and     under its own version
                                        worked out by hand, probed at the GROSS edge
multiplier_change_live_quote            a quote and an order charged at multiplier 1,  credits at the stored multiplier, new quote
                                        the multiplier set to 3, fills and cancels     at the new one
                                        that return exactly the charge
slot_release                            a full set, two keys freed by ack and cancels, freed way reused, CAPACITY at ``r + 9``
                                        a new key at ``r + 9``, ``r + 10`` and         and ``r + 10``, REPORTS_UNKNOWN
                                        ``r + 11`` after a release, a late fill
mq_hot_instrument_fills                 the mq_hot_instrument load with fills on the   zero stall, L and M exact
                                        hot slot at full report rate
reports_full_rate                       random orders and quotes at full load with     zero stall, L and M exact, order reports
                                        quote and order reports at full rate
squashed_beat_long_short                a DUPLICATE, an UNKNOWN_ID and a fenced order  LONG and SHORT at the limit and one past
                                        each followed by orders at the long and short  right behind a squashed beat
                                        limits
replace_takes_old_out                   replaces that fit the long, short and gross    headroom exactly zero
                                        limits only with the old order taken out
replace_breaks_limit                    replaces past the long, short and gross        LONG, SHORT and GROSS drops in both modes,
                                        limits with the old order taken out, and       the old order kept, UNKNOWN_ID for another
                                        replaces to another instrument or side         instrument or side
update_during_long_hot                  band updates during a 256-entry message and    every update at its marker, no SLVERR,
                                        between back-to-back quotes on the updated     ``UPDATES_APPLIED``
                                        instrument at full load
restore_fill_window                     a fill for a restored row taken at every edge  position only before the row's restore
                                        from 9 before a doomed 32-entry reject-mode    write, the old quote filled once that
                                        message's last beat to 2 past its fence, for   write comes at or before ``r + 9``, the
                                        the row its restore writes last and the one    write edge worked out from the restore
                                        it writes first                                timing rule
restore_created_slot_holdings           slots created by a reject-mode drop and by an  empty closed quote with the position and
                                        abort and given a position meanwhile, one left the open order kept, slot freed by the
                                        with nothing, and an order's slot quoted by a  report that zeroes it, an empty slot's
                                        doomed message while the order is filled       way taken by the next new key of its set
restore_reject_framing                  a reject-mode mass quote failing NOTIONAL, cut every judged entry taken back, headroom by
                                        by a long framing error on its last beat       peeks exactly the gross limit
kill_mid_message_reports                fills, cancels and exchange rejects naming the every row back as it was, positions moved
                                        versions of a message aborted by a pin kill,   by fills only, headroom the limit less
                                        taken at every edge from ``k - 6`` to          the live exposure
                                        ``k + 14``
updates_consecutive_edges               eight instrument, account and throttle         each probe judged with the table of its
                                        updates committed during a paused 256-entry    marker, two account updates on
                                        message and applied on the first beats of the  consecutive edges, RESTRICTED, ACCOUNT,
                                        probes behind it at full load                  THROTTLE and GROSS by the table in force
side_byte_values                        side bytes 0, 1, 2 and 255 on new orders,      SIDE after RESTRICTED and before QUANTITY
                                        replaces and quote and order reports, and the  and COLLAR, UNKNOWN_ID replaces, no slot
                                        cancel of a dropped order, in both modes       touched, ``REPORTS_UNKNOWN``
kill_all_scopes_full_load               refused ``KILL`` writes, then two account      SLVERR and ``KILLS_REFUSED``, no kill
                                        kills, a kill of every session and the         state change, one mass cancel per account
                                        all-scope kill at full load, then the unkill   and session, the first kill's bound and
                                        of every scope                                 the worst-case bounds of every kill, each
                                                                                       cancel's delay logged
hold_write_pool                         256-entry messages cycling over 4 x LaneCount  no hold just under, stalls exactly at
                                        + 8 and + 9 slots of one bank                  +14 to +16 (large) or +21 to +23 (small)
                                                                                       from the first beat just over
hold_write_pool_shared_slot      large  two mass quotes back to back whose lane 3      the pool count exactly at 44 and no
                                        keeps 23 slots of one bank live, with lanes 0  stall, where the entries of the two slots
                                        and 2 of one beat on one slot and lane 1 on    the other way round would hold
                                        another slot of a second bank
hold_order_bank                         one-beat cancels reading one open-order bank   the hold raised and released at the edges
                                        with fills of its orders at the full report    that the two copy levels give
                                        rate, ready compared at every edge with both
                                        copies stepped by the test from the rule
hold_instrument_store            large  eight instrument updates of one bank applied   stalls exactly at +8 to +10 from the
                                        on consecutive one-beat quotes whose lanes 1   first probe, the ninth probe at +11
                                        to 3 read changing rows of that bank
hold_kill_cancels                       an account kill during one-beat messages and   ready low exactly for the S + 1 cycles
                                        during a message open at the kill              from ``k + 7``, or from ``k + 8`` behind
                                                                                       the aborted message
return_beside_update                    a reject-mode drop with another account's      the charge back whole behind the update's
                                        update committed 0 to 20 cycles later          credit, GROSS one past it
fence_two_accounts                      two reject-mode accounts dropped back to back, FENCE for each account, both passing once
                                        mass cancels while both are fenced             the fences end
order_and_quote_limits                  quotes at the long and short limits in both    LONG and SHORT one past the limit,
                                        modes, orders on an unknown instrument, a read INSTRUMENT, ack and exchange reject, SLVERR
                                        at 0x7f0
commit_queue_full                       nine instrument commits during init, one more  SLVERR for the ninth, queue full in STATUS,
                                        than the update queue holds                    UPDATES_APPLIED of 8
order_side_byte                         new orders with side bytes 2 and 7 in both     SIDE, no slot touched, the valid order the
                                        modes, then a valid one on the key             only open quantity
alternating_accounts_credits            one-beat quotes (two-beat in the small build)  every verdict with the credits of the
                                        of two accounts in turn at full load near the  reports before it, zero stall, headroom by
                                        gross limit, with fills of both accounts'      peeks and at the GROSS edge
                                        quotes at the full report rate, account by
                                        account
slot_release_requote                    the last cancel of a slot in a full set at r,  the freed way taken from r + 12 without the
                                        with and without a requote of the slot at r +  requote, CAPACITY with it, a second new key
                                        6, and new keys of the set at r + 12 to r + 15 always CAPACITY
restore_bank_reports                    restore_bank_concentrated with fills and acks  ingress ready against the write-pool count
                                        of the bank's quotes at the full report rate   in every cycle of the restore, none skipped
                                        and peeks of the bank's keys
slot_bank_hot                           256-entry quotes over 4 x LaneCount + 9, then  every edge of the hold worked out by the
                                        + 8, slots of one bank that every lane reads   test from the write-pool rule, no hold at +
                                        in every cycle                                 8
audit_error_response                    SLVERR on one record's burst at full load,     AUDIT_CONTROL.error, the head at the failed
                                        records made while halted, the clear, then     record, AUDIT_DROPS worked out by hand, the
                                        DECERR under backpressure with the clear       restart at the head
                                        written during traffic
kill_abort_edges                        messages open at a kill with beats at k + 1    abort flag on the beat at k + 8, the
                                        and k + 7 or k + 8, in both modes, and from k  framer's zero-keep beat at k + 20, drop at
                                        + 2                                            L - 6, notice at k + 15
unkill_edges                            mass cancels of a killed scope starting at u + KILL at u + 3, passed at u + 4
                                        3 and u + 4 of an unkill, for each scope and
                                        for the pin falling inside a cycle
kill_during_discard                     a mass quote with a bad type byte whose beats  its TYPE notice at t_last + 7, the mass
                                        are being discarded when a session kill, and   cancels, the discarded beats behind them
                                        then an all-scope kill at k + 8, inject mass
                                        cancels among them
kill_reveal_touch                       a live quote, a mass quote of its account      the fill moves only the position, because
                                        whose beat at k + 8 reveals a kill abort with  the unjudged entry touches the slot, by
                                        an entry on the quote's slot, and a fill of    peek
                                        the quote at r = k + 2
kill_reveal_touch_window                a live quote, a fill of its bid at r and a     the fill moves only the position: live
                                        mass quote whose beat at k + 8 reveals a kill  quantities, notional, position and headroom
                                        abort with an entry on the slot, at r + 4 and  by peek against values worked out from the
                                        r + 8, aborted or dropped whole, in both modes specification and against the model
                                        and in the first and last lane
kill_reveal_touch_outside               the same with the revealing beat at r + 3 and  the fill lowers the live bid and returns
                                        r + 9                                          its notional, by peek and against the model
kill_reveal_touch_other_key             the same with the revealing beat at r + 4 and  the fill acts on the live quote, by peek
                                        r + 8 and its entry on another instrument of   and against the model
                                        the account or on the instrument of another
                                        account
kill_reveal_zero_keep                   the framer's zero-keep beat at k + 8 reveals   no touch from the zero-keep beat, the abort
                                        the abort inside the fill's window, behind a   beat at k + 8 + L with tkeep zero, the slot
                                        beat on the slot of a message killed at its    by peek and against the model
                                        header at r + 3, and behind filler entries of
                                        a message open at the kill
kill_during_framing_discard             a mass quote with a bad tkeep on its third     mass cancels entered between discarded
                                        beat and a new order with no tlast on its      beats, the account's orders, a requote and
                                        position, in both modes, with an account kill  the exposure by peeks as the model has
                                        and a session kill while the rest is discarded them, message counters, audit records
kill_during_abort_discard               a mass quote open at k + 8 in both modes,      a mass cancel entered between discarded
                                        aborted, and a session kill 20 edges later     beats, the account's orders, a requote and
                                        while its beats are discarded                  the exposure afterwards, message counters,
                                                                                       audit records
discard_hold_edges                      a type error, a count error, framing errors    ingress ready at every edge against the
                                        on beats 2 and 8 and a kill abort, in both     egress count worked out beside the test
                                        modes, behind a fill to 8 beats below the      from the specification's rule, the
                                        egress hold and ahead of a burst, with egress  victims' notices, message counters
                                        ready low until 20 edges after the victim
one_beat_drops_behind_long       large  150 one-beat reject-mode drops of 32 accounts  held cycles measured and predicted by the
                                        in turn, one a cycle, behind a 256-entry       model, none by the bound worked out beside
                                        reject-mode drop, with and without a passing   the test, no write pool hold
                                        quote between them
watchdog_unkill_edges                   a watchdog kill, then a heartbeat, a new       KILL at u + 3, passed at u + 4, the kill
                                        period or neither, an all-scope unkill at u,   set again at u with no restart and its mass
                                        and mass cancels starting at u + 3 and u + 4   cancels, KILL_STATE
limits_sign_bit                         account commits with long and short limits of  SLVERR and nothing queued, the old limits,
                                        2^31 - 1, 2^31 and 2^32 - 1, one of them at a  gross limit and mode kept, LIMITS_REFUSED
                                        full update queue, each followed by quotes at
                                        the limits
position_saturation                     fills that take one position past 2^31 - 1 and PEEK_POSITION at each bound,
                                        another past -2^31: quote fills, order fills   FILLS_SATURATED, LONG and SHORT at the
                                        and a fill under the in-flight rule, then      bounds with limits of 2^31 - 1
                                        quotes at the limits
freed_slot_version                      two slots of one account in a 226-entry mass   every peek field of the freed slots, among
                                        quote, cancelled side by side at three gaps,   them the version
                                        then the acks, fill and cancels of one soak
                                        run replayed at their edges
order_cancel_in_flight                  a single-order cancel that empties a slot with every peek field of the slot as the model
                                        a closed quote, while a quote entry on the     has it, the slot freed only under the
                                        slot at r + 4 to r + 8 is fenced, or at r + 7  fenced entry and the old quote back after
                                        or r + 8 is rejected in neutralize mode,       the take-back
                                        accepted or taken back
audit_drops_in_flight                   AUDIT_DROPS and AUDIT_HEAD read back to back   drops for ring room and on a full FIFO,
                                        while a 256-byte ring fills and empties at     over 1,000 reads judged
                                        random
soak                                    the random run described under Soak test, on   every output against the model, exposure by
                                        the seeds of the test list                     peeks at quiet points
soak_wide                               the soak with five knobs drawn for every       the same checks as soak
                                        epoch: quote reports to every account,
                                        register writes during messages, overlapping
                                        kills, messages open at kills, account updates
                                        behind others
slot_free_order_fill                    an order fill that empties a slot, with a      the slot by peek against the outcome worked
                                        quote entry on it at each edge from r + 3 to   out from the specification and against the
                                        r + 9: fenced, accepted, neutralized, sent     model: freed, kept with the entry's quote,
                                        whole in reject-message mode, and taken back   or restored to the old quote (to version 0
                                        after a reject-mode drop, a framing error and  when the entry wrote the freed way again)
                                        a kill abort
slot_free_quote_window                  a quote cancel of the last live side with a    the in-flight rule kept from r + 4 to
                                        fenced, accepted or dropped entry at r + 3 to  r + 8, the slot freed outside it, by peek
                                        r + 9
slot_free_way_takeover                  a full set whose emptied key has a fenced,     CAPACITY or a way for the new key, the
                                        accepted or dropped entry in flight, and a new freed key gone or kept, by peek
                                        key at r + 10 to r + 13, then again at a quiet
                                        point
slot_free_two_reports                   two order cancels two edges apart, the second  the slot freed or kept after the second
                                        emptying the slot, with an entry at r2 + 2 to  report, by peek
                                        r2 + 9
slot_free_two_lanes              large  lanes 1 and 3 of one beat on the emptied slot  both keys by peek, the single undo row of
                                        and lane 2 on another key, fenced, accepted    the slot restored
                                        with zero quantities, or dropped, at r + 3 to
                                        r + 9
slot_free_new_order                     an order fill that empties a slot, with a new  the slot kept with its old quote up to
                                        order of the account on it at r + 4 to r + 9,  r + 6, created again with no quote from
                                        accepted in either mode or rejected for its    r + 7, freed under a rejected order, by
                                        quantity                                       peek
slot_free_order_then_quote              an order fill that empties a slot, a new order the order's open quantity kept, the quote a
                                        on it at r + 6 to r + 8 and a quote entry      take-back restores (the old one when the
                                        right behind it, accepted, neutralized or      quote came before the report, none when the
                                        dropped                                        report freed the slot), by peek
slot_free_fenced_after_free             a full set whose key an order fill empties at  CAPACITY for the new key, because the entry
                                        r, a fenced entry of that key at r + 9 or      of the freed key holds the way for four
                                        r + 10 or an accepted one at r + 9, and a new  beats, then the way taken at a quiet point
                                        key at r + 11 to r + 13, and in the large      unless the freed key was quoted again, and
                                        build a way below the freed key's without a    the lower way taken at once, by peek
                                        slot and a new key at r + 10 to r + 12 behind
                                        a fenced entry at r + 9
slot_way_blocked_by_new_key             a set with one free way, an entry of a new key CAPACITY for the second key up to t + 4 and
                                        at t that writes nothing (fenced, killed,      the way from t + 5, because the first key
                                        throttled, a DUPLICATE order, a neutralized    creates a slot in the free way, then the
                                        COLLAR quote, an order rejected for its        way taken at a quiet point and the first
                                        quantity or its side byte), a second new key   key never found, by peek, and the same for
                                        at t + 1 to t + 5 (from t + 2 in the small     a fenced entry of a freed key
                                        build), then a fenced entry of a freed key at
                                        r + 11 or r + 12 and a new key behind it
slot_free_own_key                       a full set whose key an order fill empties at  the good entry accepted in the way the
                                        r, and a mass quote of that key with a COLLAR  rejected one created, by peek
                                        entry at r + 9 and a good entry right behind
                                        it
slot_free_own_way_full,                 an order fill empties key X's slot at r; X's   X's good quote accepted in its own way
slot_free_own_way_free_above,           entry that writes nothing (a COLLAR quote or   every time, and the new key accepted where
slot_free_own_way_free_below            an order over its quantity) at r + 8 to        a way beside X's has no slot and refused
                                        r + 10, its good quote at r + 9 to r + 11,     with CAPACITY in the full set, by notice
                                        and a new key of the set right behind or two   and peek
                                        beats later, in a full set and with a free
                                        way above or below X's
slot_free_refill_lanes                  an order fill empties a slot at r, a new buy   the slot's fields by peek against the
                                        refills it with its entry at r + 6 to r + 9,   model and the values the specification
                                        and the next mass quote puts the slot on       gives, headroom, egress and notices
                                        entry 1, 2 or 3, with or without a gap beat;
                                        the quote accepted, neutralized, or dropped
                                        in reject mode
slot_repeat_lanes_fills                 a mass quote repeating a key on two to four    positions, live quantities, notional,
                                        lanes of one beat, around a fill on that slot  open orders and headroom by peek, and in
                                        whose read meets the slot writes (r + 3 to     the large build also against values
                                        r + 6), for a new key, a quoted slot and a     worked out from the specification
                                        slot holding an open order
counters_in_flight                      random traffic with framing errors, drops,     every counter, AUDIT_HEAD and AUDIT_DROPS
                                        reports, refusals, saturating fills, a session read back to back and compared exactly
                                        kill and backpressure, then bursts that move   at the edges of the specification
                                        one counter each
counters_edges                          each kind of report that REPORTS_UNKNOWN       REPORTS_IN and REPORTS_UNKNOWN at r + 1,
                                        counts, one at a time, notices under notice    r + 5 and r + 13, NOTICES at the last
                                        backpressure, audit error responses with       notice beat, AUDIT_DROPS at each response
                                        records in flight and while halted, and audit  and start cycle, records that leave the
                                        data ahead of its address at random readies    FIFO before their address
peek_edges                              quiet peeks with the first status read at      PEEK_STATUS.busy at each read against the
                                        four offsets, peeks that meet a report's read  start w and the read x of the report copy,
                                        of the report copy, the same with the first    busy in the reads taken at w + 1 to x + 2
                                        status read at every offset for every report   and clear from x + 3, with x at w + 2 and
                                        delay, and peeks back to back under quotes,    w + 3 and reads on each of those edges,
                                        single orders, reports and fills               every result beside entries, single
                                                                                       orders, acks, fills and cancels, and no
                                                                                       peek left free
audit_enable_edge                       AUDIT_CONTROL.enable turned off and on twice   records in the ring exactly for the
                                        under one-beat mass cancels at full load,      messages made at w or earlier when turned
                                        whose records are made at every edge from      off and at w + 1 or later when turned on,
                                        eight before the write to seven after it       by sequence, and every record against the
                                                                                       model
frame_reveal_no_touch                   a live quote, a fill of its bid at r and a     the fill lowers the live bid and returns
                                        mass quote of the account whose second beat,   its notional, because the entries of the
                                        at r + 4 or r + 8, carries an entry on the     revealing beat touch nothing: live
                                        slot and shows a framing error (an early       quantities, notional, position and headroom
                                        tlast, or a bad tkeep with the third beat      by peek against values worked out from the
                                        discarded), dropped whole or aborted, in both  specification and against the model
                                        modes and in the first and last lane
replace_other_instrument_way            a set with one free way, a replace of an open  CAPACITY for the new key up to t + 4 and
                                        order that names the set's instrument of its   the way from t + 5, because the refused
                                        account, refused with UNKNOWN_ID (on its entry entry creates a slot in the free way, then
                                        beat in the small build), and a new key of     the way taken at a quiet point, the
                                        another account at t + 1 to t + 5 (from t + 2  named key never found and the order's
                                        in the small build)                            slot unchanged, by peek

md_visibility_edges                     a record for the instrument of an entry at     the record seen from the beat after the one
                                        every edge from three before to three after    at its edge and never at that beat, a new
                                        the last edge the entry's beat sees, in every  price (COLLAR when not seen) and a clear
                                        lane, both as a new price and as a clear flag, flag (REFERENCE when seen), MD_REFERENCE,
                                        in both modes                                  forwarding distances 0 to 3
md_age_edge                             records stamped on either side of a unit step, fresh at exactly the maximum age and
                                        probed at the last edge of a unit and the      REFERENCE one unit over, for maximum ages 0
                                        first edge of the next, after a clear whose    and 2, MD_PEEK_AGE against the counter
                                        edge gives the counter
md_time_step                            steps of ``tod_ns_i`` by hours and days both   verdicts at the age limit unchanged by the
                                        ways between a record and probes at the age    time input
                                        limit, and a fresh record after a step back
md_clear_during_long                    a clear committed at beat 20 of a 256-entry    the long message whole, the record taken
                                        message with a record inside it, records at    inside it seen by its later beats, the next
                                        the marker and one edge later, the next        message REFERENCE, the first record after
                                        message right behind it, and a record at the   the sweep seen, MD_CLEARS, clear and sweep
                                        first edge after the sweep, in both modes      during a message
md_clear_after_init                     a clear committed during init with records     the clear applied after init and the
                                        taken during init, records during init         records erased, records taken during init
                                        without a clear, and a clear committed in the  seen by the first messages, the first
                                        first cycles after init beside a message       record at r + 129, the clear reaching a
                                                                                       message from ``w + 2``
md_peek_edges                           peeks of an instrument written at every edge,  the word of the record taken at ``w + 1``,
                                        a second start while busy, a peek during a     busy until after the long message, every
                                        256-entry message, peeks of five instruments   word invalid in the sweep and the record
                                        during the sweep after a clear, and a peek     waiting for its end, a valid word after
                                        written in the first cycle after a reset       it, peeks during both kinds of sweep
md_saturation                    short  a counter saturated since init, a clear, the   every market-data entry and order
                                        age limit at C = 14 and 15, the edge at which  REFERENCE while saturated however new the
                                        C reaches 63, records and messages while       record, pulls and host-price instruments
                                        saturated, and a second clear                  untouched, saturated in MD_PEEK_STATUS,
                                                                                       fresh again after a clear
md_pull_stale                           pulls, one-sided and two-sided quotes, crossed never REFERENCE for a pull, REFERENCE
                                        and over-quantity entries on words never       after QUANTITY and before TICK and
                                        written, cleared by a record and aged out, a   COLLAR, pulls alone passing whole in
                                        restricted and a fresh instrument, and single  reject-message mode, REFERENCE for orders
                                        orders, in both modes
md_source_switch                        the collar-source bit changed by an update     the long message on the old source and the
                                        queued during a 256-entry message, both ways,  next on the new, COLLAR against the other
                                        in both modes, and on a stale instrument       price, REFERENCE gone on the host price
md_collar_edge                          market-data prices with the host price far     COLLAR exactly one past the band on both
                                        off: bands of 100, 0 and up to ``2^32 − 1``,   sides, differences to ``2^32 − 1`` without
                                        negative prices and the ends of the price      overflow, single orders at the edge
                                        range, quotes and single orders, in both modes
md_full_load                            one record at every edge while the ingress     zero ingress stall, every record taken at
                                        runs at full load with mass quotes and orders  the edge after the one before, L and M
                                        on market-data instruments and reports come at exact, MD_RECORDS plus MD_DROPS equal to
                                        full rate                                      the records sent, no REFERENCE
md_reset_mid_traffic                    a reset with random records and messages in    the first record at r + 129, seen after
                                        flight, then records at every edge from the    init, the end of init inside the stream,
                                        end of the reset sweep past the end of init    the record of the edge before the beat
                                        and a message at a chosen edge after it        seen exactly
md_drops_and_clears                     records past the table (the top id, the count  MD_RECORDS and MD_DROPS exactly, no
                                        and aliases of a row), clear flags with a      aliasing, the last record winning, a
                                        price, a record for an unconfigured            record kept for an instrument configured
                                        instrument, random bursts of clears and drops, later, MD_CLEARS, every word erased
                                        and a clear applied during a sweep
md_single_orders                        new orders and replaces against a              COLLAR and REFERENCE on single orders,
                                        market-data price, a word never written and a  dropped whole in both modes, the record of
                                        cleared word, and a record at the edge before  the edge before the order entry's beat
                                        the order entry's beat and at that beat        seen and the one at it not
md_max_age_marker                       a maximum-age update committed during a        the long message on the old maximum age,
                                        256-entry message at age 1, from 1 to 0 and    the next on the new, in both modes
                                        back, in both modes
slot_take_stale_row              small  a key X with no slot takes Y's empty slot at t Y finds no slot and takes another way, both
                                        while the row still shows Y, and Y quotes at   quotes live and found by peeks, a fill on X
                                        t + d for d from 1 to 5, in one message        moves X's position
slot_take_other_account                 X of another account takes Y's empty slot at   the same, no assertion fails
                                        t, Y quotes at t + d for d from 1 to 4
slot_take_no_write                      X takes Y's empty slot and writes nothing (a   the way holds no slot, a peek of X finds
                                        collar reject in neutralize mode, a rejected   none, Y rejected with CAPACITY up to d = 4
                                        new order, a fenced entry), with the other     and taking the way from d = 5
                                        ways of the set live, Y quotes at t + d for d
                                        from 1 to 5
slot_take_restore                small  X then Y one to four beats later in a          after the take-back Y keeps its slot and
                                        reject-mode message that is dropped, with a    its position of 7
                                        fill on Y giving a position of 7 while it is
                                        undecided
return_update_marker                    two one-beat reject-mode drops on consecutive  both accounts read their gross limit again
                                        edges, with the commit of another account's    at the quiet point
                                        update swept from t − 10 to t + 8
return_update_burst                     eight updates applied at consecutive markers   every account reads its gross limit again,
                                        beside eight one-beat drops, then 32 drops     no charge lost
                                        back to back with a commit every two cycles
kill_session_disable_edge               an account kill with SESSION_ENABLE cleared    the account dropped with no cancel before
                                        from k + 5 to k + 9, alone and behind          its group starts, its group sent whole from
                                        all-scope, session and account groups          the group's own edge, ingress ready to the
                                                                                       edge
================================ ====== ============================================== ===========================================

The instrument store hold cannot be reached in the small build. Its lane is
idle in the header beat of every message, so it writes each bank's oldest
update once per message, and updates are applied at most once per message.

Market-data cover points
------------------------

The cover points of the market-data port watch the ports only. A record that a
beat accepted at edge ``t`` has an entry for counts by its distance ``t − m``
from its own edge ``m``: 0 (not seen), 1 (the last edge seen), 2 and 3. The
others are REFERENCE as an entry reason of mass quotes in both verdicts and of
single orders, the commits of kinds 4 and 5, records taken, cleared and
dropped and records with other flag bits set, a clear committed while a
message is open and a sweep while one is open, ``MD_PEEK_STATUS`` read valid,
invalid, busy and saturated, and a peek started during the reset sweep and
during the sweep after a clear.

A saturated counter is reached only in the short-counter variant of the small
build (an age unit of 16 cycles and saturation at 63), which ``make test``
builds for the tests tagged ``small_short`` in the test list. The other
builds would need more than 30 hours of simulated time to get there.

Running the tests
-----------------

``make test BUILD=small`` runs every test of the small build, and
``TEST=<name>`` selects one. The testbench also builds with Verilator and
``--timing``, which is used for coverage. Its sources need a default time
scale of 1 ns / 1 ps for the files that set none, as the simulator commands
in tools/ already give.

A new test is a task ``test_<name>(ptr_env env)`` in one of the test files,
a line ```PTR_TEST(<name>)`` in the table at the end of the test package and
a row in the test list. The macro gives the test a runner class of its own,
so Verilator compiles every test into a separate function.

Soak test
---------

``soak`` is one long random run that mixes everything the gate sees: mass
quotes of 1 to 256 entries, new orders (some with a side byte past 1),
cancels, replaces and mass cancels of accounts in both modes, header, framing
and sequence faults, execution reports (acks, fills of live and older versions,
cancels, exchange rejects and unknown or malformed reports) after random
delays, table updates of every kind, throttle buckets with the time source
stepping both ways, kills and unkills from the host, the pin and the watchdog,
refused kill writes, and resets in mid-traffic, with random ready on egress,
notices and the audit bus. The model judges every output and every
ingress-ready cycle, and at every quiet point the test reaches the exposure
invariant is peeked for some of the run's accounts, and for all of them at the
end.

The run is cut into epochs. Each seed draws its instruments and accounts once,
and every epoch draws its message mix, gaps, ready rates and report rates again
and brings one or two events (a kill, a reset, a direct register write, or a
throttle storm). CI runs the seeds given in the test list, which keep the test
within about two minutes of simulation per build. ``make test TEST=soak SEED=n
SOAK=long`` runs one seed for 150 epochs, and ``SOAK=<epochs>`` sets the length
(raise ``TEST_TIMEOUT`` with it).

The default run keeps some cases apart that the specification leaves open or
that the model did not follow when the run was written:

* Quote reports go only to accounts that stay in neutralize mode and never see
  a framing error, so no quote report meets a restore.
* Orders that the host may replace get no exchange report until the epoch ends,
  so no single-order report falls in a replace's window.
* Direct registers are written between messages, traffic pauses around every
  unkill, and only one kill is active at a time, after the mass cancels of the
  previous one have left.
* No message is open from a kill to its abort edge ``k + 8``.
* Account updates wait for an empty update queue.

Three to five of the run's instruments take their collar from market data.
A process sends bursts of records for them, priced near their host reference
price so that fresh prices judge most entries as the host price would, with
clear flags, records for host-price instruments and records past the table
now and then. The maximum age is drawn from 0 to 3 units and changed by
updates, and host clears come with the other updates, so entries fail
REFERENCE in bursts. Every quiet point peeks each market-data instrument and
reads the market-data counters. ``soak_wide`` also moves these instruments
between the two collar sources.

``soak_wide`` is the same run with five knobs that bring these cases together
again, each drawn anew for every epoch and printed in the log: quote reports
to every account (reject-mode accounts and accounts with framing errors too),
direct register writes while messages are open, a second kill of another scope
while the first one's mass cancels still wait, traffic that goes on through a
kill, and account updates committed behind others in the update queue. The
default ``soak`` draws none of them, so its seeds keep their stimulus. A
direct register write inside a message is made while the rest of the message
is held back, so that no beat is accepted from two edges before the write
until the write has answered, because the beats next to a write may see it or
not.
