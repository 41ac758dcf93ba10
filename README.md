# Barometer-PTR

Barometer-PTR is an inline pre-trade risk gate for options market making. It
sits between the trading engine and the order-entry TCP engine, checks mass
quotes of up to 256 two-sided entries and single orders against instrument,
account and position state, and passes them at a fixed cut-through latency.
Rejected quote entries are neutralized in place, or the whole message is held
and dropped, according to the account's mode. The RTL is SystemVerilog for one
320 MHz clock on ASAP7, in a small and a large build.

```
                 +-------------------------------------------------------------------+
 order in  ----> | ptr_ing --> ptr_ref --> ptr_lane x N --> ptr_slot --> ptr_acct     |
 (AXI4-Stream)   |    |           ptr_ord (open orders) ----------------->  | (fence) |
                 |    |  update markers, kill injection                     v         |
                 |    +---------------------------------------------->  ptr_dec       | ----> order out
                 |                                                          |         | ----> reject notices
 exec reports -> | ptr_xrp --> slot / order / account second ports          |         |
 AXI4-Lite    -> | ptr_csr (registers, update queue), ptr_kill, ptr_thr     v         |
 time, kill   -> |                                                      ptr_aud ---->| ----> audit (AXI4)
                 +-------------------------------------------------------------------+
```

The documents in `doc/` are the interface specification, which decides every
behaviour question, the microarchitecture description, the test plan and the
design review. Software sees the block through the register header in `sw/`.
Which tool runs each step, and the tool versions, are written down in
`tools/`.

## Builds

| build | stream | lanes | sessions | accounts | instruments | quote slots | open orders |
|---|---|---|---|---|---|---|---|
| small | 128 bits | 1 | 2 | 64 | 4K | 8K | 2K |
| large | 512 bits | 4 | 8 | 1,024 | 16K | 64K | 16K |

## Use

```
make lint BUILD=large
make test BUILD=small SEED=11
make test BUILD=large TEST=mq_hot_instrument SEED=3
make test BUILD=small TEST=soak SEED=7 SOAK=long
make elab
make coverage formal mutants BUILD=large
make synth BUILD=large
make synth BUILD=large TOP=ptr_slot_store
make pnr BUILD=small
make equiv BUILD=small
make gate BUILD=small
```

`make test` runs every unit test and every top-level test of one build and ends
with a line `N passed, N failed`. A test listed in `dv/tests/known_failures.list`
is run and reported but does not fail the target. CI runs `bash .ci/run`, which
checks the tools it needs and installs missing Debian packages, then runs lint,
test and elab for both builds, the bounded proofs, coverage of both builds and
the mutants. `make synth` with `TOP` synthesizes one unit alone under generic
unit constraints. `make pnr`, `make equiv` and `make gate` run outside CI.
Which tool runs each step, and the tool versions, are written down in
`tools/README.rst`.

## Features that work

- Framing of both stream widths: type, length, session and sequence checks,
  framing errors (short, long, bad `tkeep`) with discard to `tlast`, the
  start-of-frame time stamp, lane unpacking, update markers between messages.
- Instrument table with one read per lane per cycle. Every update takes effect
  exactly at its marker, through a pending store per bank with read bypass and
  reuse of a row read in the cycle before.
- Every static entry check: unknown or restricted instrument, the side byte of
  an order (SIDE), crossed, locked (when configured), quantity, collar
  (inclusive), two-tier tick, per-side notional from the two-stage multiply.
- Account records with mode, the account fence behind a restored message, and
  the open-order table with DUPLICATE, UNKNOWN_ID, a full order set, a report
  copy and write queues shared by both copies.
- The quote-slot table: 4-way hashed, one lane copy per lane holding the whole
  quote and a report copy, versioned records with split quote and holding
  parts, one shared write pool with merging and reservations at ingest,
  forwarding across lanes and beats, CAPACITY on a full set, slot release, and
  empty slots taken over by new keys.
- The one-cycle headroom loop with per-lane corrected headroom, LONG, SHORT and
  GROSS, replaces judged with the old order taken out, and message-level
  rejects decided a stage ahead.
- The restore of a dropped reject-mode mass quote, a late LENGTH drop and an
  aborted message: the undo log brings back each slot's whole quote (prices,
  quantities, multiplier, version, closed flag, notional), two rows per cycle
  nearest fence first, and keeps positions and open orders. Reports act on a
  restored quote as on any other, and a report on a quote whose message may
  still be taken back moves only the position.
- Execution reports in both packings: quote and single-order fills, cancels,
  exchange rejects and acks, applied at a fixed point between two beats with
  the in-flight rule, credits into the loop, unknown and malformed reports
  counted.
- Throttle (session and account buckets in micro-tokens, exact to the cycle,
  refill product over two stages) and kill (host, pin and watchdog, three
  scopes, refused kill writes answered with SLVERR and counted, abort of the
  open message, mass cancels in alternating session and account groups within
  a stated worst-case bound).
- Neutralize mode with exact latency L, reject-message mode with exact M, drops
  whole, the late-rejection abort, compact reject notices that keep pace with
  the ingress, egress backpressure, and the ingress credit.
- The audit writer (one record per message into the host ring over the AXI4
  master, drops counted), the statistics counters, the AXI4-Lite register file
  with staging registers, update queue and peek registers.

## Verification

The testbench drives `ptr_top` through its ports only and judges every output
and every ingress-ready cycle against a transaction-level model written from
the specification (`doc/testplan.rst`). The exposure invariant (headroom equals
the gross limit less the sum of slot exposures) is read from the block by peeks
at the quiet points of every top-level test and checked in the model at every
quiet point. The `soak` test mixes every message type, reports, updates,
throttles, kills, framing errors and resets with random ready on every output,
on fixed seeds in CI and for as long as `SOAK` asks outside it. Mutants, line
and branch coverage and the bounded proofs are described in `doc/testplan.rst`
and `doc/microarchitecture.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| L, neutralize mode | at most 24, fixed | 12 in every message, both builds | `make test TEST=latency_full_load` |
| M, reject-message mode | at most 6, fixed | 6 in every message, both builds | `make test TEST=latency_full_load` |
| ingress stall at full load, egress ready | 0 cycles | 0, both builds, also with reports at full rate and fills on a hot slot | `make test TEST=latency_full_load`, `TEST=mq_hot_instrument`, `TEST=reports_full_rate`, `TEST=mq_hot_instrument_fills` |
| worst setup slack at 320 MHz, slow corner, large | 0 or more | −14 ps by the layout estimate, −732 ps on the netlist as written | `make synth BUILD=large` |
| worst setup slack at 320 MHz, slow corner, small | 0 or more | +47 ps by the layout estimate, −1,387 ps on the netlist as written | `make synth BUILD=small` |
| registers, large | at most 300,000 | 195,577 (was 815,370) | `make synth BUILD=large` |
| size, large | | 2,346,973 cells, 11,726 macros, 5.45 mm² | `make synth BUILD=large` |
| size, small | | 537,278 cells (87,661 registers, 742 macros), 0.45 mm² | `make synth BUILD=small` |
| quote-slot store alone, large | | 33,842 registers, 30,024 of them in the write pool | `make synth BUILD=large TOP=ptr_slot_store` |
| mutants | every row killed or waived | 37 killed, 1 waived (M0049) | `make mutants` |
| bounded proofs | pass | headroom loop, depth 4 (four lanes) and 6 (two lanes) | `make formal` |

The synthesis figures were taken on the design as merged before the last fix
to the undo log, which only narrows the undo rows. Synthesis reads the whole design at full size with the
RAMs as ASAP7 macros. Its layout estimate counts wires, the clock tree and port
buffers, and the netlist figure times the unbuffered netlist with an ideal
clock. The worst estimated path of the large build is the throttle's refill
multiply, and the worst netlist paths are wide address nets that fan out to
many small macros (throttle account buckets, the write pool into the slot
banks). Place and route has not been run.

Message rates follow from one message start per beat. In the large build a
cancel carries 41 Gb/s of payload, a single order 82 Gb/s and a mass quote of
three entries 164 Gb/s, so only mass quotes of two or more entries fill a
100GbE link. The specification has the table per type.

## Known issues

- The large build misses 320 MHz by 14 ps by the layout estimate and by 732 ps
  on the netlist as written (`make synth BUILD=large`). Two attempts in RTL
  took the headroom loop off the worst path (message-level rejects decided a
  stage ahead, all gross compares of select made at once). The worst estimated
  path is now the throttle's refill multiply, and the worst netlist paths are
  wide address nets into many small macros, which layout buffers.
- The large build places 11,726 macros (5.13 mm² of macro area), because each
  slot way is split into quote and holding RAMs and the report copy keeps whole
  records. Layout at full size is not practical, so place and route will run
  the large build at reduced table sizes. The small build has 742 macros (was
  210) for the same reasons.
- Synthesis warns that `ptr_ord` reads `report_write` inside a function
  without an argument, and that `ptr_fence` and `ptr_dec_ntc` each have a read
  that can pass the end of its array. Simulation and the netlist can differ
  there, and no test isolates it yet.
- A restored quote keeps its live quantities and notional, but its prices,
  multiplier and version read 0, because the undo log is filled from the lane
  copies. Reports cannot act on it until the slot is next quoted (the
  specification's section "Restore" states the rule).
- `notices_keep_pace` (small) fails: restores run one row per cycle, one after
  another, so the restore of a short reject-mode drop that waits behind the
  restore of a 38- or 40-entry drop misses its fence end and holds the ingress
  for 14 cycles. The restore rule of "Ingress ready" allows that hold, and its
  promise of no hold with every message rejected forbids it. A faster restore
  walk, with matching write-pool rules, would remove it.
- A report that acts on the live version of a quote whose message is later
  taken back (only an aborted neutralize message) returns that notional twice,
  so headroom is overstated for that account. No test covers it yet.
- A replace within two beats of its own order, or of a report on that order,
  is rejected with UNKNOWN_ID (a conservative rule in the specification). A
  replace must keep its order's instrument and side.
- `ptr_ord` takes the side from bit 0 of the side byte, while the lanes and the
  slot path treat any nonzero byte as a sell, so a replace of an order sent
  with side byte 2 is rejected with UNKNOWN_ID.
- The reference model does not yet follow the replace window against reports,
  the mass-cancel waiting rules, the open-order bank hold or the instrument
  store hold, so tests keep those cases apart or accept them unchecked.
- The edges at which the report copy is read for reports and peeks are not
  specified, so the write-pool hold cannot be predicted exactly while reports
  or peeks touch a bank (design review W-3), and the model's pool check pauses
  then.
- Two account updates on consecutive edges can apply later than the marker
  rule, because the account units can decline an update in the cycle after
  another. No test covers it.
- The mass-cancel bound holds only when no other kill's cancels are waiting,
  and kills of accounts at or above the account count are ignored.
- Mutant M0049 is waived: the audit writer's restart clears the halt flag at
  the first edge after reset, before its record FIFO can hand over a record, so
  no record sees the flag's reset value. This is reasoned, not proved.
- Coverage and place and route (`make coverage`, `make pnr`) are not built and
  fail with a message. `make formal` proves only the headroom loop, bounded at
  depth 4 (four lanes) and 6 (two lanes) on arithmetic narrowed to 8 bits, and
  takes about 11 minutes, so CI does not run it yet.
