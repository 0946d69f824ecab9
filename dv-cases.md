# Field extract and insert: cases for the RTL

Each case names the program, the stimulus, what the specification expects and what the design did.
The tests run with `make test-top BUILD_DIR=build-dv` and `make test-parse BUILD_DIR=build-dv`; a
single test runs with `python3 dv/tb/run_top.py ... --only NAME` or `run_parse.py ... --only NAME`.

## Encoding read by the tests

The assembler and the model take vb from bits 20:16 and vd or vs from 25:21, as the slot-1 table
now states. Example: `vxtr v3, v5, 64, 8, m2` is 0x34654440.

## Cases

### C1: field extract and insert were ILLEGAL before the RTL landed (closed)
- Program: `dv/tests/cases/field_sweep.s` and every other field test.
- Seen on the RTL of commit 3339515: fault ILLEGAL in slot 1 at the first `vxtr` or `vins`.
- Closed by commits 110259c and 1d76f3c: on b95a730 `make test-top` passes 88 of 88 tests and
  `make test-parse` 6 of 6 (parse_51 3.78 and parse_52 3.80 cycles per packet, gather_rate
  1.51 cycles per gather, extract_ring 1.00 cycles per extract).

### C2: a_commit_in_order fired around a one-pass loop with a vector load (closed)
- Program: `dv/tests/cases/commit_order_loop.s` (test `commit_order_loop` in `test-top`), cut
  down from `random_field_17` (gen_random.py --seed 17 --field). No field instruction is left in
  it: 16 vector loads, 7 compares into masks, two `crcctx` context loads (32 `cctx` in slot 3),
  `li`s, a `nop`, then `loopi 1, l1`, `vld v1, 0(r2)`, `l1: nop`, `halt`.
- Stimulus: testbench seed 7 (also 1, 2 and 3), no host backpressure options.
- Expected: the program halts after 150 bundles as on the model (`halted after 150 bundles,
  pc 092`), with no checker error.
- Seen: `bmt_lsu_chk.sv:191` `a_commit_in_order` fails at cycle 3679 (simulation time 7357) on
  b95a730, and at the same cycle on 3339515, so it predates field extract and insert. The full
  random_field_17 fails the same way at cycle 5021. Removing single bundles from the prologue
  moves the timing and hides it, so it looks timing-dependent; the RTL was not read to find out
  whether the checker or the unit is wrong.
- Frequency: of gen_random.py --field seeds 20 to 79 (60 programs) run once on 66afa9a, seeds
  31, 34, 35, 37, 61, 62, 66, 71, 72 and 76 fail with this assertion, all between cycles 5010 and
  5128, a little after the prologue's two `crcctx` loads. No other kind of failure was seen. The
  same seeds generated with --no-crc (no `crcctx`, `ccrc` or `csum`) all pass, so the CRC
  commands in slot 3 take part.

- Closed by commit 0b62a40 (the checker compares commit sequence numbers within half their
  range): on it `make test-top` passes 92 of 92 tests, commit_order_loop and random_field_17
  included, and the ten failing seeds above pass.

## Parse-and-rewrite program, for reference
- Program: written by `dv/tests/parse/gen_parse.py` from the loop body in
  `dv/tests/parse/schedule.py`; one pass of the loop finishes batch n and starts batch n + 1.
- Per batch: 41 slot-1 syllables, 51 slot-2 syllables, 1 slot-3 `vcupd`, 2 slot-0 `addi`,
  in 58 bundles. Slot 2 is the busiest slot.
- Latencies that the schedule assumes: extract 10 cycles (the load-store latency table), 11 for
  extracts whose lanes start at different header offsets, vector ALU 3, `vcupd` 3. Measured on
  the committed RTL with a probe: `vld` to a dependent bundle 10 cycles, vector ALU 3, `vcupd` 3.
- The limit when it was slower: with a schedule for one batch at a time the loop was
  latency-bound (about 76 cycles per batch). Overlapping two batches does not fit the register
  files: 7 usable mask registers and 18 free vector registers (10 hold constants, 4 carry values
  between passes) are used to the last register by the present body.
