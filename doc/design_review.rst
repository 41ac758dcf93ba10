Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second review of the plan later added the cases marked R2, the
review of the quote-slot write pool added the cases marked W, and the review
of the restore plan added the cases marked RS. The table
keeps each failing case, its severity, what was done about it, and the test or
run that covers it. A cover entry in italics names a test that is planned but
does not exist yet, a test that exists and is listed as a known failure in
``dv/tests/known_failures.list``, or a run that has not yet given a result on
the present design. Unit tests are named after their unit
(``ptr_acct_loop``), and the headroom proof is ``formal/ptr_acct_loop.sby``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - 1
     - Two back-to-back beats quote the same slots in neutralize mode. A
       rejected entry also changes its slot, so headroom with the previous
       beat left out is not among the sixteen outcome sums.
     - serious
     - A slot's value after a beat depends only on that beat's last lane on
       it. Beat n sums against a zero base and computes a correction for each
       decision vector of beat n-1, folded in carry-save form.
     - shared_slots_headroom_edge, ptr_acct_loop, headroom proof (``make formal``)
   * - 2
     - A fill for the live version lands between a re-quote's slot read and
       its write, so the re-quote's delta uses the notional before the fill
       and headroom drifts.
     - serious
     - A report is ordered after every order-path write whose entry has read
       the slot, so that fill finds the newer version and moves only the
       position.
     - fill_at_every_offset
   * - 3
     - Report credits are lost when written to a table copy while the
       account's message is in flight, or erased by a checkpoint restore.
     - serious
     - Headroom has one live copy that takes credits. A restore adds back the
       message's own applied deltas.
     - credits_during_messages
   * - 4
     - Messages start on beat boundaries, so back-to-back cancels in the large
       build carry 41 Gb/s and single orders 82 Gb/s.
     - serious
     - Not changed. At most one message starts per beat, because two accounts
       in one beat would need two headroom loops per cycle. The rate per
       message type is stated in the specification and the README.
     - latency_full_load
   * - 5
     - Back-to-back 3-entry quotes keep every instrument read port busy, so a
       single-port copy never takes an update and commits are refused.
     - serious
     - Each instrument copy takes updates through a write port of its own,
       built from banks with a pending write and read bypass.
     - updates_back_to_back_quotes
   * - 6
     - The report path borrowed an idle lane replica, which a hot instrument
       never leaves idle.
     - serious
     - The report path has its own copy of the slot fields it reads.
     - mq_hot_instrument_fills
   * - 7
     - 64-byte audit records take four beats on the 128-bit master, so short
       messages at full rate lose three records in four.
     - minor
     - 32-byte records plus 16 bytes per further 128 entries. Drops are
       counted.
     - audit_sustained
   * - 8
     - A one-beat reject-mode message behind a 65-beat one cannot leave six
       cycles after its last beat.
     - minor
     - L and M are exact when the egress is free, and the specification
       states the condition.
     - reject_queue_behind_long
   * - 9
     - An undo that rewrites whole rows erases positions moved by fills, and a
       report that straddles an undo write puts the doomed quote back.
     - serious
     - Undo writes carry quote fields only and are ordered against reports
       like order-path writes. The conservative fill rule is specified.
     - fill_during_doom
   * - 10
     - A 512-entry undo ring is overwritten by other accounts while a
       256-entry doomed message replays into one bank.
     - serious
     - The ring holds at least 1,024 entries and ingress ready drops when it
       cannot take the writes in flight.
     - restore_bank_concentrated
   * - 11
     - A commit in the first cycles after reset is applied during init and
       then cleared by the init engine.
     - serious
     - The update queue holds every commit until init completes.
     - commit_after_reset
   * - 12
     - Kill arrives while the trading engine pauses in mid-message, so the
       mass cancels wait for the message to end.
     - serious
     - The message in flight gets a fixed number of cycles, then it is
       aborted and its remaining beats are discarded.
     - kill_mid_message
   * - 13
     - The throttle capped the refill, not the level, so an idle account
       banks tokens and bursts past its rate.
     - minor
     - The level is capped at one millisecond's worth.
     - throttle_time_step
   * - 14
     - A watchdog on the time input fires on a forward time step.
     - minor
     - The watchdog counts clock cycles.
     - watchdog_expiry
   * - 15
     - Lane copies from two-port register files need about 640 macros in the
       small build, which is placed and routed whole.
     - serious
     - Every slot copy is built from single-port macros and drains its own
       queue when not read.
     - make pnr BUILD=small (260 macros, every net routed)
   * - 16
     - Alternating-account one-beat messages plus credits need 1.5 headroom
       reads and writes per cycle.
     - minor
     - Headroom is kept in flops.
     - alternating_accounts_credits
   * - 17
     - A report credit added to the loop as a separate 64-bit add makes the
       loop about 3.4 ns.
     - minor
     - Credits and corrections enter in carry-save form.
     - make synth BUILD=large
   * - R2-1
     - The correction for the previous beat is added to headroom before the
       entry that earns it is judged. With a gross limit of 100, S accepted at
       100 in beat n-1, and beat n quoting T at 80 (lane 0) and S at 100
       (lane 1), lane 0 is accepted and lane 1 rejected, the wrong way round.
     - serious
     - Each lane gets its own corrected headroom, holding only corrections for
       slots replaced by that lane or an earlier one, compared with sums that
       stop at that lane.
     - shared_slots_headroom_edge, ptr_acct_loop, headroom proof (``make formal``)
   * - R2-2
     - Long and short limits are checked before earlier orders on the same
       slot are decided. Two buy orders of 60 in consecutive cycles against a
       long limit of 100 both pass.
     - serious
     - The quantity checks are computed at resolve for every outcome of the
       undecided beats n-1 and n-2 on the slot and chosen with their actual
       decisions.
     - long_limit_back_to_back_orders, ptr_acct_loop
   * - R2-3
     - Undoing a message fenced behind a doomed one restores a quote the
       exchange never saw, or waits for beats that ingress no longer accepts.
     - serious
     - A fenced message makes no slot, undo-log or headroom change. The fence
       is known before its first select stage.
     - reject_doom_first_last, framing_errors
   * - R2-4
     - A small-build order whose entry beat arrives long after its header is
       due on egress before its verdict exists.
     - serious
     - The header leaves at L. A rejection decided more than L − 6 cycles
       after the first beat ends the message with the abort flag and changes
       no state.
     - order_entry_late
   * - R2-5
     - A fill after a multiplier change returns a notional computed with the
       new multiplier, leaving headroom too high.
     - serious
     - The slot and the open-order record keep the multiplier used at
       acceptance, in the undo fields too, and every credit uses it.
     - multiplier_change_live_quote
   * - R2-6
     - Slots have no release rule. Never releasing fills sets for good, and
       releasing at zero quantity loses a late fill's position.
     - serious
     - A slot is released only when empty, flat and with its last version
       acknowledged. Versions come from sequence and entry index, which both
       sides see.
     - slot_release
   * - W-1
     - A replace whose entry names another instrument than its open order
       (order on instrument 5 replaced by one on instrument 9, large build,
       one replace per beat). The order must leave slot (A, 5) and join slot
       (A, 9), but the pool takes one lane write per lane, in the set that lane
       read at ingest, and the report port takes one write in two cycles. Slot
       (A, 5) keeps the old open quantity, so a later buy of 50 on instrument 5
       against a long limit of 100 is rejected with LONG, and account exposure
       no longer equals the sum of its slot exposures. The specification says
       both that a replace changes price and quantity and that it rewrites the
       instrument and side.
     - serious
     - The specification now requires a replace to keep its order's
       instrument and side. One that names another is rejected with
       UNKNOWN_ID and dropped whole, so a replace writes one slot only.
     - replace_breaks_limit (a replace to another instrument and to another
       side)
   * - W-2
     - A cancel for live version V1 empties and frees slot S, last beat at
       edge ``r``, and beat ``r + 6`` requotes S with V2. In serial order the
       requote comes first, so the cancel finds V2 live and frees nothing. The
       report can only know that after the select stage of beat ``r + 6`` (edge
       ``r + 11``), yet the changed specification gives the freed way to "the
       next beat", which read as the beat accepted at ``r + 9`` needs the free
       in the pool by edge ``r + 10``. A new key of S's set in beat ``r + 9``
       is then either wrongly given CAPACITY or given a way that V2 is still
       written into.
     - serious
     - The specification keeps edge ``r + 11`` as the first start that can
       take a freed way, which a report read after the write of beat
       ``r + 6`` (edge ``r + 12``) still meets, because a lane read in the
       cycle ending at ``r + 12`` sees the pool after that edge.
     - slot_release for a freed way tried by beats ``r + 9`` to ``r + 11``,
       slot_release_requote for beats ``r + 12`` to ``r + 15``
   * - W-3
     - The specification defines ``ing_tready_o`` from the pool count, which
       falls when a bank drains into a free report copy. When the report copy
       reads a bank (a report's read, a peek) is not specified, nor which
       header checks the "framer's header checks" that start lane reads are.
       With the count at ``9 × LaneCount`` and an entry of bank B pending only
       in the report copy, a report on bank B decides whether the count drops
       at one edge or the next, and so whether the ingress is ready in that
       cycle. A testbench cannot predict it.
     - minor
     - The specification now lists the checks that start a lane read and
       gives the cycle of every report-copy read: ``r + 9`` for a quote
       report in range and a single-order report that finds its order, and
       ``w + 2`` or ``w + 3`` after a ``PEEK_START`` write, with the bank of
       each.
     - restore_bank_reports
   * - W-4
     - Small build, a mass quote of account 0 cycling over instruments 0, 4,
       8, 12 and 16 at full load. Every entry falls in bank 0 and the one lane
       reads bank 0 in every cycle, so its copy never drains the five live
       entries. After the write of the fifth entry (edge ``t + 10``) the count
       is 5 live plus 5 reads, above the mark of 9, and the ingress is held. A
       held cycle drains one entry, which is rewritten within five beats, so
       the ingress stalls about one cycle in six. The plan's bound covers four
       slots in one bank.
     - minor
     - The hold mark is raised by 8, so up to 12 distinct slots (small) and
       24 (large) in a bank that every lane reads in every cycle never hold.
       A thirteenth still holds the ingress, as the specification states.
     - slot_bank_hot, 12 and 13 slots in one bank (24 and 25 large)
   * - RS-1
     - A reject-mode drop has replaced quote V of slot S (bid 10 at 100) with
       V' (bid 20 at 120), and its restore writes S back at edge ``x``. A fill
       of V with ``r = x − 10`` reads V' at ``r + 9``, its multipliers take
       120, and the restore brings back V's version and quantity before the
       version compare, so 4 × 120 is credited instead of 4 × 100 and the
       notional later wraps.
     - serious
     - A restore write to the slot at ``r + 10`` to ``r + 12`` counts as a
       rewrite of the quote, so the report moves only the position. The
       specification now says so: a take-back that still makes a restore
       write at ``r + 10`` or later keeps its quotes undecided.
     - ptr_slot_report, fill_during_doom
   * - RS-2
     - Large build, a 256-entry reject-mode drop followed by one-beat drops of
       rotating accounts, one per cycle. The walk serves one take-back per
       cycle, each one-beat drop has the nearer fence, and the long drop gets
       no cycle until its countdown runs low, then the short ones wait past
       theirs and the ingress is held with every message rejected.
     - serious
     - When the nearest take-back has one row left, the second row of the
       cycle is the newest row of the next take-back, if it lies in the other
       RAM, so one-row take-backs and a long one share the walk.
     - ptr_slot_undo, one_beat_drops_behind_long (large build)
   * - RS-3
     - With the walk held by the pool, or behind the stream of RS-2, more than
       eight take-backs join the list, and one that finds no place is never
       restored while its charge still goes back.
     - serious
     - The list has 16 places, and the ingress is held while the take-backs
       in it plus the mass-quote ends in stages 1 to 6 reach 14. The
       specification lists the hold in Ingress ready, and the undo checker
       asserts that no take-back joins a full list.
     - ptr_slot_undo (a burst of one-beat drops with the walk held)
   * - RS-4
     - An append that waits for its bank is read by the walk in the next
       cycle, which would return the old contents of the row.
     - minor
     - None needed: the RAM wrapper serves a read of a waiting row from its
       pending register. The plan now says so.
     - ptr_slot_undo, ptr_ram_nr1w
   * - RS-5
     - A kill abort while the ingress is paused has no revealing beat, so the
       join edge and the fence of the take-back are undefined.
     - minor
     - The framer ends the message with a beat of its own at ``k + 8``, and
       the specification now gives ``d = k + 13``.
     - kill_mid_message, kill_abort_edges
   * - RS-6
     - Two sessions of one account count sequences in step. A cancel of a
       session-0 quote that meets a session-1 take-back with the same
       sequence bits does nothing, and the quote stays in exposure until the
       slot is quoted again.
     - minor
     - The quote part keeps the session of the message that wrote it, and the
       undecided check compares it too.
     - ptr_slot_report
   * - MD-1
     - Ages were taken from the time input. With a maximum age of 16 units, a
       price stamped at 1000 rejects an entry at 1100 (age 100), and after the
       time input steps back to 1010 the next entry sees age 10 and passes on
       a price 100 units old.
     - serious
     - Ages come from a coarse counter of clock cycles that time steps cannot
       move. It restarts at every clear and saturates, and a saturated
       counter makes every price stale.
     - md_time_step, md_age_edge, ptr_mdp
   * - MD-2
     - The host clear took effect at its command's edge. A clear at cycle 30
       of a 65-beat reject-mode quote passes beats 0 to 29 and dooms the
       message on beat 30.
     - serious
     - The clear is a queued update and takes effect at its marker, between
       two messages.
     - md_clear_during_long, md_clear_after_init
   * - MD-3
     - A peek read lane 0's copy with no forwarding and no sweep rule, so a
       peek of an instrument written at the same edge returned unknown data
       and a peek during a sweep returned a row not yet cleared.
     - minor
     - The peek goes through the lanes' forwarding and sweep rules and shows
       the word as a beat accepted at the edge before its read would see it.
     - md_peek_edges, ptr_mdp
   * - MD-4
     - The stamp wrapped after about 39 hours, and a clear once a trading day
       allows 48 hours between clears, so a 39-hour-old price looked fresh.
     - minor
     - The counter saturates instead of wrapping, and every price is stale
       while it is saturated.
     - md_saturation (short-counter build), ptr_mdp
   * - MD-5
     - A pull (both quantities zero) on an instrument with a stale price was
       rejected with REFERENCE, which dooms a reject-mode message and leaves
       the stale quote live at the exchange.
     - minor
     - REFERENCE applies to present sides only, like the collar.
     - md_pull_stale, ptr_lane
   * - MD-6
     - The age compare and the collar against a run-time reference are each
       an add and a compare (about 2.2 ns) after the register-file read and a
       128-way output mux, which does not fit the lookup cycle.
     - minor
     - The word is registered at the end of the lookup cycle and both
       compares are made in the resolve cycle. No stage is added.
     - ``make synth`` in both builds: no market-data path among the worst,
       small +3.0 ps, large −60.6 ps on the slot report path
