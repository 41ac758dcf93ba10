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
make elab
make synth BUILD=large
make formal
make mutants
```

`make test` runs every unit test and every top-level test of one build and ends
with a line `N passed, N failed`. CI runs `bash .ci/run`, which checks the tools
it needs and installs missing Debian packages, then runs lint, test and elab for
both builds and the enabled mutants.

## Features that work

- Framing of both stream widths: type, length, session and sequence checks,
  framing errors (short, long, bad `tkeep`) with discard to `tlast`, the
  start-of-frame time stamp, lane unpacking, update markers between messages.
- Instrument table with one read per lane per cycle, updates applied between
  messages with read bypass.
- Every static entry check: unknown or restricted instrument, crossed, locked
  (when configured), quantity, collar (inclusive), two-tier tick, per-side
  notional from the two-stage multiply.
- Account records with mode, the account fence behind a restored message, and
  the open-order table with DUPLICATE, UNKNOWN_ID and a full order set.
- The quote-slot table (4-way hashed, one copy per lane, write queues per
  bank, forwarding across lanes and beats, CAPACITY on a full set) and the
  one-cycle headroom loop with per-lane corrected headroom, LONG, SHORT and
  GROSS, and the undo log that takes back a dropped reject-mode mass quote.
- Neutralize mode with exact latency L, reject-message mode with exact M, drops
  whole, the late-rejection abort, reject notices, egress backpressure, and the
  ingress credit.
- The AXI4-Lite register file, staging registers and the update queue, with
  SLVERR when full and commits held during init.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| L, neutralize mode | at most 24, fixed | 12 in every message, both builds | `make test TEST=latency_full_load` |
| M, reject-message mode | at most 6, fixed | 6 in every message, both builds | `make test TEST=latency_full_load` |
| ingress stall at full load, egress ready | 0 cycles | 0, both builds | `make test TEST=latency_full_load`, `TEST=mq_hot_instrument` |
| worst setup slack at 320 MHz, slow corner, small | 0 or more | +60 ps by the layout estimate, −256 ps on the netlist as written | `make synth BUILD=small` |
| worst setup slack at 320 MHz, slow corner, large | 0 or more | −425 ps by the layout estimate, −657 ps on the netlist as written | `make synth BUILD=large` |
| size, small | | 280,628 cells (56,112 registers, 210 macros), 0.21 mm² | `make synth BUILD=small` |
| size, large | | 8,288,545 cells (815,370 registers, 1,456 macros), 4.59 mm² | `make synth BUILD=large` |

Synthesis reads the whole design at full size with the RAMs as ASAP7 macros.
Its layout estimate counts wires, the clock tree and port buffers, and the
netlist figure times the unbuffered netlist with an ideal clock. The worst path
of both builds runs from the account unit's select-stage registers through the
squash of message-level rejects into the headroom loop. Place and route has not
been run.

Message rates follow from one message start per beat. In the large build a
cancel carries 41 Gb/s of payload, a single order 82 Gb/s and a mass quote of
three entries 164 Gb/s, so only mass quotes of two or more entries fill a
100GbE link. The specification has the table per type.

## Known issues

- The large build misses 320 MHz by 425 ps (layout estimate, `make synth
  BUILD=large`) and the small build's unbuffered netlist by 256 ps. The worst
  path is the squash of message-level rejects into the headroom loop, which
  must move a stage earlier. The lane multiplier paths were fixed in RTL once.
- The large build has 815,370 registers because the quote-slot write queues
  and copies keep much of their state in flops. They must move into macros
  before place and route.
- The execution-report path is not built, so `rpt_tready_o` stays low and no
  report moves a position or returns exposure. The quote-slot table has no
  report copy and never frees a slot.
- The audit writer is not built, so the audit master stays idle. The statistics
  counters sit in the register file for now.
- The kill unit is not built. The kill pin only reaches `STATUS`, and the `KILL`,
  `WATCHDOG_PERIOD` and `HEARTBEAT` registers have no effect yet.
- The throttle is not built, so no message is rejected with THROTTLE.
- A restore writes back whole slot records, positions included, which is right
  only while no report can move a position.
- A replace is judged like a new order: the order it replaces is not taken out
  of the worst case and its notional is not `old`.
- The slot path keeps its own copy of account modes and limits, because the
  account unit has no spare read port for the old gross limit.
- LONG and SHORT of the next two beats of an account on the slot of a squashed
  quote beat (fenced or rejected at message level) assume that beat wrote the
  slot, so they can be wrong in that case.
- Tests listed in `dv/tests/known_failures.list` fail for the missing report
  and audit paths, each with its reason there.
- An instrument update can be applied later than the marker rule says when
  eight instrument updates wait for banks read in nearly every cycle. The
  specification states the case and the reference model does not predict it.
  The slot and restore ingress holds are not modelled or tested yet either.
- A stream of one-beat messages that are all rejected needs more notice beats
  than ingress beats, so the notice queue stalls the ingress. The
  specification states the condition.
- Mutants M0020 and M0021 are waived: they clear the side stored in an open
  order, which only the report path will read, so no test can see them yet.
  The other 28 rows are killed (`make mutants`).
- Coverage and place and route (`make coverage`, `make pnr`) are not built and
  fail with a message. `make formal` proves only the headroom loop, bounded
  at depth 4 (four lanes) and 6 (two lanes) on arithmetic narrowed to 8 bits,
  and takes about 11 minutes, so CI does not run it yet.
