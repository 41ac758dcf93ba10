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
| worst setup slack at 320 MHz, slow corner, large | 0 or more | see below | `make synth BUILD=large` |
| worst setup slack at 320 MHz, slow corner, small | 0 or more | see below | `make synth BUILD=small` |

Message rates follow from one message start per beat. In the large build a
cancel carries 41 Gb/s of payload, a single order 82 Gb/s and a mass quote of
three entries 164 Gb/s, so only mass quotes of two or more entries fill a
100GbE link. The specification has the table per type.

## Known issues

- The execution-report path is not built, so `rpt_tready_o` stays low and no
  report moves a position or returns exposure.
- The audit writer is not built, so the audit master stays idle. The statistics
  counters sit in the register file for now.
- The kill unit is not built. The kill pin only reaches `STATUS`, and the `KILL`,
  `WATCHDOG_PERIOD` and `HEARTBEAT` registers have no effect yet.
- The throttle is not built, so no message is rejected with THROTTLE.
- Restore after a dropped reject-mode message or an abort is not built. The
  fence is, so later messages of the account are rejected as specified.
- Tests listed in `dv/tests/known_failures.list` fail for the missing parts
  above, each with its reason there.
- An instrument update can be applied later than the marker rule says when
  eight instrument updates wait for banks read in nearly every cycle. The
  specification states the case and the reference model does not predict it.
- A stream of one-beat messages that are all rejected needs more notice beats
  than ingress beats, so the notice queue stalls the ingress. The
  specification states the condition.
- Mutants M0020 and M0021 are waived: they clear the side stored in an open
  order, which only the report path will read, so no test can see them yet.
- Coverage and place and route (`make coverage`, `make pnr`) are not built and
  fail with a message. `make formal` proves only the headroom loop, bounded
  at depth 4 (four lanes) and 6 (two lanes) on arithmetic narrowed to 8 bits.
- The mutant table holds 20 rows of the 30 the flow aims at. The remaining
  units get their share when their own tests pass.
