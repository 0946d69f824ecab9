# Field extract and insert: cases for the RTL

Each case names the program, the stimulus, what the specification expects and what the design did.
The tests run with `make test-top BUILD_DIR=build-dv` and `make test-parse BUILD_DIR=build-dv`; a
single test runs with `python3 dv/tb/run_top.py ... --only NAME` or `run_parse.py ... --only NAME`.

## Encoding read by the tests

The assembler and the model take vb from bits 20:16 and vd or vs from 25:21, as the slot-1 table
now states. Example: `vxtr v3, v5, 64, 8, m2` is 0x34654440.

## Cases

### C1: field extract and insert are ILLEGAL on the committed RTL
- Program: `dv/tests/cases/field_sweep.s` (also every other field test).
- Stimulus: the first `vxtr` (slot 1, op 0x0D, width 1 to 32).
- Expected: the extract executes (isa, Field extract and insert).
- Seen on the RTL of commit 3339515: fault ILLEGAL in slot 1 at the first `vxtr` or `vins`.
  This is the state before field extract and insert are built.
