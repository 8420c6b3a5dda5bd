# Ivinghoe-MIMO

Ivinghoe-MIMO is a coordinated-beamforming precoder and detector for a TDD
massive-MIMO radio, written in SystemVerilog. For every group of four resource
blocks it orthonormalizes the channels of up to 8 protected neighbor-cell
users, projects them out of the own-cell channels, and forms regularized
zero-forcing downlink weights and MMSE uplink weights for up to 16 own-cell
layers on 64 antennas, through a Gram matrix and a Cholesky factorization in
fixed point with a block exponent per group. Both weight sets therefore place
nulls toward the protected users.

The RTL is version 1.0. Its `ID` register reads `0x4956_0100`, with the
major version 1 in bits 15:8 and the minor version 0 in bits 7:0 (Interface
Specification, section 3). This is release 1.0. Both builds pass their
gate-level test and reset check on the layout-preset netlist, and 21 pieces
are laid out clean at both corners. Two pieces are not laid out after two
or more attempts each, and the whole tops were not synthesized at the full
preset. Both are listed in Known Issues with their reasons.

Two builds are made from the same units. Both tops instantiate `ivm_core`,
which holds everything the builds share, and add what differs. The inline
build (`ivm_top`) applies the weights to the layer and antenna sample streams
with a 384-MAC array.

```
 s_axil ──> ivm_axil_cdc ──> ivm_regs ───────────────────────────────────> irq
                               │ descriptors, control, status
                           ivm_job_seq ─── bank control ────┐
                               │ groups                     │
 s_chan ──> ivm_chan_ingest ──> ivm_weight_engine ──> ivm_weight_store (2 banks)
            4-group buffer      ivm_load  ivm_orth           │ serving bank
                                ivm_proj  ivm_gram           v
                                ivm_solve (ivm_chol,   ivm_apply_array
                                  ivm_rsqrt)             s_layer ──> m_ant[0..7]
                                ivm_vec_engine           s_ant[0..7] ──> m_layer
                         ivm_power_mgr: column and engine clock gates
```

The weights-only build (`ivm_top_weights`) has no apply array and no sample
streams. Its AXI4 master fetches descriptors from a ring in memory and writes
each group's weight sets, with their exponents, gains and flags, to memory.

```
 s_axil ──> ivm_axil_cdc ──> ivm_regs ───────────────────────────────────> irq
                               │ ring, status area, control
                           ivm_job_seq <── descriptors ──┐
                               │ groups                  │
 s_chan ──> ivm_chan_ingest ──> ivm_weight_engine ──> ivm_weight_store (2 banks)
                                                         │ group records
                                                    ivm_axi_master ──> m_axi (512 bits)
                                                      fetch, pack, write, status records
                         ivm_power_mgr: engine clock gates
```

## Features

- AXI4-Lite registers on their own clock, with interrupts, a sticky error log
  with its first-error record, counters and a 16-deep descriptor queue.
- Per-slot descriptors with ordering checks, slot closing, two weight banks,
  a bank pointer per stream, the atomic swap at each stream's first symbol of
  a slot, late-slot handling with one fallback bank for both streams, bank
  release by declared symbol counts, abandonment of a bank whose slot both
  streams have passed, a 64-slot record window that a stream leaves by
  starting a slot far from its own, slot records that expire after
  `SLOT_TIMEOUT` core cycles without a symbol decision, so that the slot
  after a pause of any length is served from its own bank, an end at the
  start of each pause to every bank, open slot and queued descriptor that no
  stream has started, a drop of such banks when a new slot follows a jump of
  the streams, and one take response for every descriptor, in order.
- A 512-bit channel stream with group matching that mutes only lost groups,
  a memory of the last four abandoned slots, ordered by when each was last
  named, whose estimates are drained silently, and which forgets a slot when
  a descriptor of it is pushed or it is given a bank again, and every slot
  when the slot records expire,
  block-exponent normalization
  of the own rows, a shift of its own for every neighbor row, and a
  four-group buffer.
- A weight engine on 64 complex MAC lanes: modified Gram-Schmidt with one
  re-orthogonalization pass and rank detection, projection with a guard and
  a row shift and with collapse flags, the Gram matrix, interleaved Cholesky
  factorizations with a pivot floor, substitutions for both weight sets with
  a prescale chosen per group and a saturation counter, per-layer and common
  antenna-power normalization, 12-bit weights with one downlink exponent per
  group and one uplink exponent per layer, and the MMSE gains for the SINR
  estimate.
- Reciprocity calibration in both builds: a shadow table of one Q2.14
  coefficient per antenna written through a register window, with refusal of
  coefficients above magnitude 1.0 and of writes while a commit is pending.
  A commit binds to the first job dispatched into a newly assigned bank, so
  every group of a bank uses one table. The downlink prescale multiplies the
  own rows by the calibration row in the vector engine at no cost in cycles,
  so each downlink weight of antenna `a` is multiplied by `c_a` ahead of the
  power normalization. `CAL_STATUS` gives the commit count of the bank in
  force on each stream, and the weights-only group record carries its bank's
  count and enable.
- An apply array of 64 x 6 complex MACs shared group by group between the
  downlink and uplink streams, with saturation counters, a symbol watchdog
  and the SINR estimate of every stream lane on the last beat of every uplink
  symbol.
- A power manager with a clock gate per apply-array column and per engine
  unit, operand isolation of idle columns, chip-select gating of the weight
  store, and enable counters in the registers that stop together when the
  window is full.
- In the weights-only build, an AXI4 512-bit master with a descriptor ring and
  doorbell, bursts that never cross 4 KB, up to 8 writes outstanding, a
  status record per slot, abort of a slot on an AXI error response, and a
  stop request that quiets the port before a reset.

Two presets are built from one configuration struct: `CFG_FULL` (64
antennas, 16 layers) and `CFG_LAYOUT` (16 antennas, 4 layers).

## Documents

The block is specified and its verification recorded in the files below.
Software brings the block up and drives it in the order given in the
Interface Specification, section 1.1, with the offsets and fields of the C
register header. The tests of `dv/tests/top_bringup` follow that order on
both builds, with the values of the header compiled as software would use
them.

| Document | Contents |
|---|---|
| doc/interface.rst | Ivinghoe-MIMO Interface Specification: ports, registers, descriptors, slot and bank rules, resets, apply array, power management, weights-only build |
| doc/numerics.rst | Ivinghoe-MIMO Numerics Specification: formats, rounding, vector engine operations, neighbor basis, projection, Cholesky, solve |
| doc/verification.rst | Ivinghoe-MIMO Formal Verification: formal models, environment, properties, results and gate-level checks |
| doc/design_review.rst | Ivinghoe-MIMO Design Review Record: review findings, their fixes and the tests that cover them |
| include/ivm_regs.h | C register header |
| dv/mutants/README.rst | Mutation Table: columns, removed rows, drawing, outcomes, proofs, runs and the waived row of the mutation runs |
| dv/mutants/table.csv | deliberate test bugs of the mutation runs |
| dv/coverage/exclusions.txt | lines, branch arms and cover points left out of the coverage figures, each with its reason |

## Running

The test command is `make ci`. The tests run once, in the coverage build, and
a failing test fails `make coverage` and so `make ci`. The tools below must be
on the path.

| Tool | Needed by |
|---|---|
| Verilator 5.052 with `verilator_coverage` | lint, tests, coverage, mutants, `make gls` |
| slang | lint |
| Yosys with `read_slang` | elab, formal, `make gls` |
| SymbiYosys with Yices 2 (`yices-smt2`) and `yosys-abc` | formal |
| Verible (`verible-verilog-format`) | lint, `make format`, `make tables` |
| GCC | the Verilator builds, and the C register header in the bring-up tests |
| GNU Make | every target |
| Python 3.11 or later with `venv` | tests and the target scripts |
| ccache (optional) | reuse of unchanged objects across Verilator builds, installed by `.ci/run` through apt when missing |
| Icarus Verilog (`iverilog`, `vvp`) | `make gls` (outside CI) |
| `openroad` and an OpenROAD flow with the ASAP7 platform, named by `FLOW_HOME` | synthesis and layout, and the cell models of `make gls` (outside CI) |

On a clean clone, `.ci/run` checks for the tools of CI, installs ccache when
it is missing and apt can install it, installs the Python packages of
`dv/requirements.txt` into a private environment in `build/ci-venv` and runs
`make ci PYTHON=python` with it. `make ci` prints the time of each of its
parts. `make formal`
checks for its own solvers. Where those packages are already installed,
`make ci PYTHON=<interpreter>` can be run directly, and the other targets
take the same `PYTHON`. The environment can also be made without running CI,
and the quick targets and single tests then run from it.

```
python3 -m venv build/ci-venv
build/ci-venv/bin/python -m pip install -r dv/requirements.txt

make lint elab formal PYTHON=build/ci-venv/bin/python
make test PYTHON=build/ci-venv/bin/python TESTS=dv/tests/top/test_top_regs.py
make test PYTHON=build/ci-venv/bin/python \
  TESTS='dv/tests/top_bringup/test_bringup_weights.py::test_bringup_weights[layout]'
```

A test id holds brackets and is quoted for the shell, as in the last line.

Builds and results go to `build/` of the clone. `BUILD` moves those of lint,
elab, coverage, formal, mutants, synthesis, layout and `make gls`, and
`make clean` removes that folder. `IVM_BUILD_DIR` moves those of `make test`
and `make accuracy`. `make gls` takes its netlist from the synthesis results
under its own `BUILD`, so both runs must be given the same one.

Parallel jobs follow the cores that `nproc` reports, unless `JOBS`,
`TEST_JOBS`, `COV_JOBS` or `MUTANT_JOBS` is given. `make formal` runs two
tasks at a time, and the flow targets take their counts from the variables of
the second table below. `make test` and `make coverage` hand the test cases to
the pytest workers one at a time (pytest-xdist `loadgroup`), so the cases of
one file can run on several workers at once. The cases of `test_accuracy.py`
and of `test_saturation_cases.py` read one shared simulation run and are kept
together on one worker. Each case runs in a folder of its own under its build,
and a build shared by several cases is made once, under a lock. Build names
with the same sources, parameters and options share one model, whose folder
under `sim/` is named after the top and a hash of them. Each Verilator
build compiles with its share of the cores, or with `IVM_BUILD_JOBS`, and
through ccache when it is on the path (cache in `ccache` of the build folder,
or `CCACHE_DIR`). The build and run times of every call, wall clock and CPU,
are appended to `sim/times.log` of the build folder. The workers start the
test files in the order of `dv/tests/durations.csv`, longest first, with any
file that it does not list ahead of them. `make durations` writes that file
again from the CPU times of the last `make coverage`. `TESTS`
narrows `make test` and `make coverage` to some files or test ids, and
`MUTANT_ROWS` narrows the mutant targets to some rows. A narrowed
`make coverage` writes its report but fails its per-file and cover point
checks, which are met only by the whole test set. The targets are listed
below.

| Target | What it does |
|---|---|
| `make ci` | `make lint`, `make elab`, `make coverage`, `make formal` and `make mutants`, in that order, so the counts of the mutation table are the last lines of its log |
| `make lint` | Verilator `-Wall` and slang on both presets of both builds, and the Verible format check of `rtl/` |
| `make format` | formats `rtl/` with the flags in `verible.flags` |
| `make test` | every cocotb test in `dv/tests` not marked long, without coverage |
| `make elab` | Yosys reads both builds at both presets and checks for latches, loops, undriven and multiply driven nets, and at the layout preset that every reset net reaches reset pins only |
| `make mutants` | every row of `dv/mutants/table.csv`, each on a copy of `rtl/`. Fails on a row that is not killed, proved equivalent or waived, and on more than two waived rows |
| `make mutants-ci` | the quick set of `dv/mutants/table.csv` (column `ci`) for development (outside CI) |
| `make formal` | SymbiYosys: induction proofs of the job sequencer in both builds, the descriptor FIFO order, the bank rules of the weight store and apply loader, the error log, counters and calibration state of the register file in both builds and the power counters, the register bridge under a bus reset that every flop may meet late, a bounded run of the weight store sums and of the bridge's request fields, and covers of every antecedent. Fails on an undecided proof or an unreached cover |
| `make coverage` | line, branch and toggle coverage of `rtl/` and the cover points of `dv/coverage` over the tests of `make test`. Fails on a file under 90% of its counted lines or of its counted branch arms, an unhit cover point or a stale exclusion |
| `make coverage-report` | the coverage summary of the last coverage run again, without running the tests |
| `make durations` | the run order of the test files in `dv/tests/durations.csv`, from the CPU times of the last coverage run |
| `make test-long` | further random seeds, the slot record expiry at the `SLOT_TIMEOUT` reset value, and the pause and renew cases of `test_top_recovery.py` at the full preset other than the four that `make test` runs there (outside CI) |
| `make test-full-slot` | three slots of 68 groups with 16 layers, 8 nulls and both streams at the full-band rate (outside CI) |
| `make accuracy` | the whole accuracy sweep on the RTL against float64, with the reported points outside the stated channel class (outside CI) |
| `make accuracy-tail` | the bit-accurate transaction model over 3,036 groups of the stated channel class against float64. Fails on any group outside a target and prints the worst group of each figure (outside CI) |
| `make synth`, `make synth-<unit>`, `make synth-full-units` | OpenROAD flow synthesis and slow-corner timing of both whole tops, of one unit (any module of `rtl/` or `syn/slices`), or of every unit and array slice at the full preset. `make synth` takes its preset from `SYN_PRESET` and `make synth-<unit>` from `PRESET`, both `FULL` unless given, and `make synth` ignores `PRESET` (outside CI, needs `FLOW_HOME`) |
| `make synth-units` | `make synth-<unit>` of the units of `SYN_UNITS` in `syn/synth.mk` at the layout preset, the whole weights-only top among them (outside CI) |
| `make gls` | the top-level test `zero_noise` of the weights-only build on its synthesized netlist in Verilator, and its reset from X in Icarus with every control output checked (outside CI, needs the netlist of `make synth-ivm_top_weights PRESET=LAYOUT` under the same `BUILD`). `make gls GLS_TOP=ivm_top` runs the top-level test `ports_only_slot` and the reset check on the inline netlist. `GLS_SIM=icarus` runs the test in Icarus instead |
| `make gls-test`, `make gls-reset` | either check of `make gls` alone |
| `make pnr` | layout of each piece of `syn/pnr_pieces.csv` at the layout preset through the stock flow at both corners, then the summary of `syn/pnr_report.py` (outside CI, needs `FLOW_HOME`) |
| `make pnr-<piece>`, `make pnr-report` | layout of one piece, or the summary that gives the best figure of each piece and the reason for each piece without one |
| `make tables` | regenerates the two constant tables of `rtl/`, the reciprocal square root table and the SINR log table |
| `make clean` | removes `build/`, or `BUILD` |

The variables of the flow targets are listed below. The temporary folders are
shared by every clone on the machine unless they are set.

| Variable | Default | Effect |
|---|---|---|
| `SYN_PRESET`, `PRESET` | `FULL` | preset of `make synth` and of `make synth-<unit>` |
| `SYN_CORES`, `PNR_CORES` | 4 | cores of one synthesis or layout run |
| `SYN_TMP`, `PNR_TMP` | one fixed folder each | temporary folder of synthesis and of layout |
| `PNR_UNITS` | pieces marked `yes` in `syn/pnr_pieces.csv` | pieces of `make pnr` and `make pnr-report` |
| `GLS_TOP` | `ivm_top_weights` | top of `make gls` |
| `GLS_SIM` | `verilator` | simulator of `make gls-test` |
| `GLS_JOBS` | 2 | compile jobs of the gate-level Verilator build |
| `OPENROAD` | `openroad` | timing tool run after synthesis |

## Integration

Each build is compiled from its own file list, `rtl/ivm_top.f` for the inline
build and `rtl/ivm_top_weights.f` for the weights-only build. The lists name
their files relative to `rtl/`, so they are given with `-F`, and `rtl/` is
the include folder. The top parameter `CFG` (type `ivm_pkg::ivm_cfg_t`)
selects the preset and is `ivm_pkg::CFG_FULL` unless set. A testbench or an
SoC instantiates the layout preset as
`ivm_top_weights #(.CFG(ivm_pkg::CFG_LAYOUT))`, and the Makefile passes the
same presets to the tools as 192-bit values.

```
verilator --lint-only -Wall -Irtl -F rtl/ivm_top_weights.f --top-module ivm_top_weights
```

Simulation needs no define. The synthesis flow sets `SYNTHESIS` and
`IVM_ASAP7_MACROS`, and the second maps the RAM wrappers and the clock gate to
the ASAP7 macros and cell of `syn/asap7`. Without it the wrappers keep their
own RAM models, which the tests use. The ports, the clocks and the register
sequence of each build are those of the Interface Specification, sections 1.1,
2 and 8.

## Measured Results

The figures below were measured by the tests and targets named. Those in
`dv/tests` without a long marker run in `make test`.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| Weight throughput, 64 antennas, 16 layers, 8 nulls | 2,117 cycles per group | at most 2,400 | `dv/tests/top_null/test_top_null_rate.py` |
| Weight throughput, same, empty nulling set | 1,149 cycles per group | | `dv/tests/engine/test_weight_engine.py` (`weight_engine_rate`) |
| Last estimate to a complete slot, 8 nulls | 11,315 cycles | at most 184,320 | `dv/tests/top_null/test_top_null_rate.py` |
| Weights-only build, 64 antennas, 16 layers, memory latency 50 to 200 cycles with random stalls | 2,116 cycles per group with 8 nulls, 1,148 without | at most 2,400 | `dv/tests/top_weights/test_weights_rate.py` |
| Null depth, 1 to 8 nulls, Rayleigh and shaped to condition number 29 | -49.5 dB worst (layout preset -55.2 dB) | at most -30 dB | `dv/tests/top_null/test_top_null.py` (`null_depth`) |
| Null depth, neighbor rows 60 dB below to 36 dB above the own rows, group exponents 31 and -46 | -54.3 dB worst (layout preset -58.4 dB) | at most -30 dB | `dv/tests/top_null/test_top_null.py` (`extreme_exponents`) |
| Null depth, full-scale line-of-sight own rows with neighbors close to them | -51.8 dB worst, largest projected lane 73,729 of 131,072 (layout preset -36.2 dB) | at most -30 dB | `dv/tests/top_null/test_top_null.py` (`line_of_sight`) |
| Basis error, largest entry of Q^H Q - I | 1.3e-4 with weak neighbor rows beside a flat full-scale row, 8.7e-5 in every other case (layout preset 6.5e-5) | bound 2.4e-4 (Numerics Specification, section 13.6) | every `dv/tests/top_null` case |
| Largest lane of a basis removal, spike neighbors removed from full-scale rows, 8 nulls | 100,499 (layout preset 53,803), no saturated operation | below 2^17 (Numerics Specification, section 13.1) | `dv/tests/top_null/test_top_null.py` (`basis_edges`) |
| Null depth, full-scale neighbor rows 1.2 times above the rank threshold, in pairs and in a chain, 8 nulls | -50.8 dB worst (layout preset -56.8 dB), every direction kept | at most -30 dB | `dv/tests/top_null/test_top_null.py` (`basis_edges`) |
| Neighbor rows of 0 and 1, 87 to 90 dB below a flat full-scale neighbor row, 8 nulls | downlink weight error -51.0 dB, uplink SINR within 0.085 dB of float64, null depth -48.2 dB worst (layout preset -59.4 dB, 0.011 dB, -53.5 dB) | at most -40 dB, within 0.3 dB, at most -30 dB | `dv/tests/top_null/test_top_null.py` (`weak_neighbor_rows`) |
| Downlink EVM against float64, condition numbers 3 to 29, 0 to 30 dB | -42.4 dB worst without nulls, -44.3 dB with 8 nulls | at most -40 dB | `make accuracy` |
| Uplink SINR against float64 at 20 dB SNR | 0.161 dB with 8 nulls and 0.135 dB without at condition number 29 with one weak direction, at most 0.140 dB elsewhere and with layer power spreads up to 20 dB | within 0.3 dB | `make accuracy`, short seed set in `make test` |
| Uplink SINR, downlink EVM and null depth of the transaction model over 3,036 groups of the stated class at 20 dB SNR | 0.249 dB worst with 8 nulls and 0.156 dB without, -41.6 dB worst, -40.3 dB worst, no saturated solve, basis or projection operation, so no forward pass is repeated | within 0.3 dB, at most -40 dB, at most -30 dB | `make accuracy-tail` |
| Uplink SINR outside the stated class (condition numbers 20 and 29 with a 20 dB layer power spread) | 0.20 to 0.45 dB, downlink EVM down to -38.8 dB | reported, not asserted | `make accuracy` |
| Null depth in the accuracy sweep, 8 nulls | -40.6 dB worst | at most -30 dB | `make accuracy` |
| Weight throughput with calibration, 64 antennas, 16 layers, 8 nulls | 2,117 cycles per group for the 34 calibrated groups, equal to the same groups without it, in both builds | at most 2,400, and unchanged by calibration | `dv/tests/top_null/test_top_null_rate.py`, `dv/tests/top_weights/test_weights_rate.py` (`throughput_nulls`) |
| Calibrated class groups on both tops at the layout preset, random tables (magnitude 0.5 to 1.0) and tables of magnitude exactly 1.0 and 0.5 | every weight word and record word equal to the model, downlink EVM -51.2 dB worst, uplink SINR within 0.014 dB (weights-only 0.040 dB), uplink words unchanged, `CNT_SOLVE_SAT` reads 0. These figures were measured before the table scale of the Numerics Specification, section 15, was added | at most -40 dB, within 0.3 dB | `dv/tests/top_cal/test_cal_accuracy.py`, `dv/tests/top_cal/test_cal_records.py` |
| Null depth on the true downlink rows `h_n[a] / c_a`, same tests | -39.9 dB worst summed (weights-only -40.9 dB), -36.9 dB worst for a single user. With the enable clear on the same channel the depth is no better than -3.6 dB summed, which the tests assert is above -30 dB | at most -30 dB | same |
| Calibrated slot of the full-preset rate test (34 groups, random table) | every word equal to the model, null depth -48.2 dB, downlink weight error -49.3 dB, uplink SINR within 0.117 dB | at most -30 dB, at most -40 dB, within 0.3 dB | `dv/tests/top_null/test_top_null_rate.py` |
| Transaction model over 3,036 class groups with calibration | random tables: EVM -40.7 dB worst, SINR within 0.249 dB, null depth -38.8 dB, no saturated operation, uplink unchanged. Tables of magnitude 0.5: EVM -40.9 dB worst with the table scale, where it was -37.9 dB (31 groups over -40 dB) without it | at most -40 dB, within 0.3 dB, at most -30 dB | `make accuracy-tail` |
| Calibration control in both builds (mid-slot commit with both streams, refusals, late slot, reused slot number, first slot after a core reset, order restart, core reset and bus reset with a table written) | every weight word, output beat and record word equal to the model with the table of its bank, the stream counts of `CAL_STATUS` as the Interface Specification, section 5.7, gives them | | `dv/tests/top_cal/test_cal_control.py`, `dv/tests/top_cal/test_cal_weights.py` |
| Solve saturation channels (prescale, forward, backward) | accuracy targets met, no saturated solve operation, `CNT_SOLVE_SAT` reads 0 | at most -40 dB weight error | `dv/tests/engine/test_saturation_cases.py`, `dv/tests/top_null/test_top_solve.py` |
| Groups across the stated class on `ivm_top` (condition numbers 3 to 29, one weak direction, 0 and 8 nulls, layer power spreads) and the three saturation channels | every word equal to the model, `CNT_SOLVE_SAT` and `CNT_BASIS_SAT` read 0 | no saturated operation | `dv/tests/top_null/test_top_solve.py` (`class_groups`) |
| `CNT_BASIS_SAT` with dependent neighbor rows and `RANK_THRESHOLD` at 0 | reads 1, equal to the model, and clears on a write, in both builds | counts every saturated basis and projection operation | `dv/tests/top_null/test_top_solve.py`, `dv/tests/top_weights/test_weights_records.py` (`basis_counter`) |
| Own rows of zeros, condition numbers up to 29, 0 to 8 nulls | every word equal to the model and to the model of the same group without that user, the layer flagged collapsed with SINR code `0x80`, other users -51.1 dB downlink weight error and within 0.077 dB uplink SINR (layout preset -59.1 dB, 0.007 dB), null depth -50.4 dB (layout preset -60.3 dB). Beside two clipping spike rows the zero row takes no gain, and `CNT_SOLVE_SAT` equals the count without that user | at most -40 dB, within 0.3 dB, at most -30 dB | `dv/tests/top_null/test_top_solve.py` (`zero_row`, `zero_row_spikes`) |
| Solve requests and cycles per group | 832 requests and 919 cycles at 64 antennas and 16 layers, 984 and 1,131 with a repeated uplink forward pass, 88 and 153 at 16 antennas and 4 layers | equal to the Numerics Specification, section 7.5 | `dv/tests/engine/test_solve_schedule.py` |
| Uplink error by stage, condition number 29 with one weak direction | block normalization below 0.001 dB, factor 0.067 dB, substitutions 0.122 dB, 12-bit weights 0.135 dB | | `dv/tests/engine/test_error_terms.py` |
| Full slot run: margin of the reused bank before its first symbol | 13,796 cycles, no late slot, every subcarrier once and in order (24 minutes), measured before the solve row prescale, which adds 37 cycles per group | complete before the first symbol | `make test-full-slot` |
| Apply array, cycles per subcarrier at 16, 12, 6 layers | 3, 2, 1 | 3 at 16 layers | `dv/tests/apply/test_apply.py` |
| SINR estimate, two descriptors with different `own_mask` in one slot, 20 dB | reported code within 0.21 dB of float64, sums within 0.05 dB, shared lane `0x80` | | `dv/tests/top_apply/test_top_apply.py` (`sinr_two_descriptors`) |
| Column clock enable duty, 4 layers, quarter of groups, full preset | 7.3% downlink, 7.7% uplink, 7.6% in TDD | at most 12% | `dv/tests/top_power/test_top_power.py` (`column_duty`) |
| Column clock enable duty, same load, layout preset | 13.3% downlink, 13.5% uplink | at most 12% | `dv/tests/top_power/test_power_layout.py` (known issue) |
| Power counters at a full window | every counter holds, 1,510 cycles against the model with 8-bit counters | | `dv/tests/top_power/test_power_counters.py` |
| Gate-level test, weights-only netlist at the layout preset (497,289 cells of `make synth-ivm_top_weights PRESET=LAYOUT` on this RTL) | `zero_noise` passes in Verilator, every record word equal to the model (11.6 minutes for the test, 17 minutes and 7.2 GB for both checks, beside CI, a layout and a synthesis) | passes | `make gls` (`gls-test`) |
| Reset from X in Icarus, same weights-only netlist | 17 control outputs known and the request outputs low in each of the 1,000 cycles after release, and the 42 bits of fixed `m_axi` fields (ID, size, burst, lock, cache, protection, QoS) at their values (the data outputs, which may carry X, are listed and not checked) | every control output known | `make gls` (`gls-reset`) |
| Gate-level test, inline netlist at the layout preset (867,896 cells of `make synth-ivm_top PRESET=LAYOUT` on this RTL) | `ports_only_slot` passes in Verilator, one slot of three groups with 0, 3 and 8 nulls and one downlink and one uplink symbol, every output beat and five counters equal to the model (19.2 minutes for the test, 28.1 minutes for both checks, beside a two-core CI run) | passes | `make gls GLS_TOP=ivm_top` (`gls-test`) |
| Reset from X in Icarus, same inline netlist | 20 control outputs known and the valid outputs low in each of the 1,000 cycles after release | every control output known | `make gls GLS_TOP=ivm_top` (`gls-reset`) |
| Whole inline top at the layout preset, before placement | 867,896 cells, no failing endpoint, worst setup slack 319.0 ps (vector lane shift into a row file macro), 58 minutes and 4.5 GB beside CI, a layout and a synthesis | no failing endpoint | `make synth-ivm_top PRESET=LAYOUT` |
| Whole weights-only top at the layout preset, before placement | 497,289 cells, no failing endpoint, worst setup slack 347.8 ps (vector lane shift into a row file macro), 34 minutes beside other runs | no failing endpoint | `make synth-ivm_top_weights PRESET=LAYOUT` |
| Formal proofs | every property proved (k-induction depth 2 to 5, PDR), bounded runs of the sums (8 steps) and of the register bridge's request fields (48 steps), every cover reached, 302 s wall in `.ci/run` beside a two-core CI run | | `make formal` |
| Line coverage | every RTL file at least 90% of its counted lines, 97.1% of 5,467 lines hit before exclusions | at least 90% per file | `make coverage` |
| Branch coverage | every RTL file at least 90% of its counted branch arms, 96.8% of 1,656 arms hit before exclusions, lowest `ivm_job_seq_symbol` (9 of 10) | at least 90% per file | `make coverage` |
| Cover points | every point hit except the Gram wait of `ivm_weight_engine`, which no input can reach, and the layer-by-pass cross bins that no preset can reach | every point hit | `make coverage` |
| Toggle coverage | 88.5% of all toggle points | | `make coverage` |
| CI run time on this 8-core machine | 41 minutes for the whole of `.ci/run` with an empty HOME on a clean clone of this revision before its last two changes, which touch only this README and the calls of ten sequencer cases: lint 25 s, elab 42 s, `make coverage` 22.4 minutes (tests 18.0 minutes, 464 passed, 2 expected failures), `make formal` 358 s and the whole mutation table 11.3 minutes with eight jobs | about 30 minutes | `.ci/run` |
| CI run time on two cores (`taskset -c 0,1`, so `nproc` reports 2) | 101 minutes (6,047 s from the clone to the end, 6,032 s of it in the five steps) for the whole of `.ci/run` with an empty HOME on a clean clone of the revision before the two sequencer cases of the dispatch wait were added: lint 23 s, elab 46 s, `make coverage` 62.4 minutes (tests 58.4 minutes, 462 passed, 2 expected failures), `make formal` 320 s and the whole mutation table 31.6 minutes with two jobs (212 rows: 193 killed, 18 proved equivalent, 1 waived). The sequencer tests and the whole test set ran on the other six cores during part of it. The present revision, which adds the two short cases, was not timed on two cores | under 100 minutes | `.ci/run` |
| Mutant rows | 212 rows: 193 killed by their tests, 18 proved equivalent, 1 waived (row 135, with the argument in the Mutation Table, section 6). In `.ci/run` the whole table passed in 11.3 minutes with eight jobs. Row 159 is row 34 of the first draw, back on the take count of the AXI4 master, and row 100 is proved by k-induction | every row killed or proved equivalent, at most two waived | `.ci/run`, `make mutants` |

The accuracy sweep runs on the weight engine over 288 groups, with the rows
normalized as the ingest does: channels shaped to condition numbers of about
3, 10, 20 and 29 (also with one weak direction), downlink regularization for
0 to 30 dB SNR, 0 and 8 nulls, and uplink layer power spreads of 10 and 20 dB.
264 groups are asserted and 24 outside the stated class are reported. A short
seed set of it runs in `make test`. The null-depth tests also assert the
accuracy targets on their own groups.

Synthesis at the slow corner (2,713 ps), with the port delays of
`syn/constraints.sdc`, was run unit by unit with `make synth-<unit>
PRESET=FULL`. The figure below is the worst setup slack of the unit. Every
unit meets timing except `ivm_vop_issue_slice`, which is listed in Known
Issues. The rows of `ivm_job_seq` and `ivm_chan_ingest` were measured on
the present RTL, with the end of unstarted slots at the start of a pause and
the forget of a pushed slot in the ingest. The rows of `ivm_axil_cdc` and
`ivm_regs` were measured on the RTL before those changes, with the slot
record expiry and the synchronous bus reset of the register bridge, and
those changes leave both units alone. The rows of `ivm_load`, `ivm_solve`,
`ivm_axi_master`, `ivm_vec_slice` and `ivm_vop_issue_slice` were measured on
the RTL with reciprocity calibration, whose logic those changes leave alone. Each
of those runs took 2.3 to 30.1 minutes with a peak of 0.36 to 1.2 GB, beside
other runs at a load average of 14 to 38. `ivm_apply_column`, whose
antenna rows now sit in row groups of four with the same register levels,
was not timed again, so its row and the row of the whole array at the layout
preset are those of the earlier RTL. `ivm_weight_engine` has no row of its
own. The two arrays are timed as their repeated slices.
`ivm_apply_column` is one column of the apply array
with its 64 antennas and its uplink tree, and `ivm_apply_dl_out` holds the
downlink output trees over the 6 columns. `ivm_vec_slice` (in `syn/slices`)
stands for the vector engine: its 64-lane dot-product and power trees, one
lane and both read copies of one row file quarter. `ivm_vop_issue_slice`
(also in `syn/slices`) times the vector operation handshake of
`ivm_weight_engine` whole: the five requesting units, the owner select, the
issue logic of the vector engine with every row file macro, and the activity
and clock gate enable logic, with the lanes cut at a register. Its worst path
runs from the owner register through the row address and the hazard check to
the row file read enables. The layout-preset figure of `ivm_solve` in the
piece table (163.8 ps) was measured before calibration. The worst path of
`ivm_load` is now the calibration copy beat, combinational from
`cal_table_i` to `cal_req_o`, which `ivm_vop_issue_slice` times between
registers. The worst path of `ivm_regs` runs from `desc_push_rsp_i` through
the error event count into the adder of `CNT_ERR`.

| Unit | Preset | Macros | Cells | Area (um^2) | Worst setup slack |
|---|---|---|---|---|---|
| `ivm_axil_cdc` | full | | 788 | 145.7 | 1,539.1 ps |
| `ivm_regs` | full | | 28,123 | 3,991.0 | 466.1 ps |
| `ivm_job_seq` | full | | 24,431 | 3,356.5 | 812.8 ps |
| `ivm_chan_ingest` | full | 8 `fakeram7_256x256` | 40,677 | 27,628.0 | 980.8 ps |
| `ivm_power_mgr` | full | | 3,203 | 422.8 | 531.9 ps |
| `ivm_weight_store` | full | 138 `fakeram7_256x256` | 112,678 | 397,222.5 | 868.2 ps |
| `ivm_load` | full | | 19,717 | 2,630.3 | 750.8 ps |
| `ivm_orth` | full | | 19,485 | 2,484.0 | 569.6 ps |
| `ivm_proj` | full | 1 `fakeregfile_128x64` | 13,825 | 2,142.6 | 404.9 ps |
| `ivm_gram` | full | | 4,679 | 542.2 | 795.1 ps |
| `ivm_chol` | full | 8 `fakeregfile_128x64` | 73,737 | 11,702.0 | 596.4 ps |
| `ivm_solve` | full | 14 `fakeregfile_128x64` | 117,325 | 18,712.7 | 170.9 ps |
| `ivm_rsqrt` | full | | 7,726 | 914.5 | 1,145.0 ps |
| `ivm_vec_slice` (vector engine slice) | full | 18 `fakeregfile_128x64` | 61,125 | 14,580.2 | 173.6 ps |
| `ivm_vop_issue_slice` (vector operation handshake) | full | 87 `fakeregfile_128x64` | 178,927 | 48,828.7 | -349.7 ps (538 failing endpoints) |
| `ivm_axi_master` | full | 12 `fakeregfile_128x64` | 38,386 | 8,777.3 | 589.2 ps |
| `ivm_apply_front` | full | 9 `fakeregfile_128x64` | 6,713 | 3,487.5 | 574.0 ps |
| `ivm_apply_loader` | full | | 5,831 | 758.2 | 634.0 ps |
| `ivm_apply_issue` | full | | 14,321 | 2,047.6 | 478.0 ps |
| `ivm_apply_column` (array slice) | full | | 424,925 | 53,815.7 | 459.4 ps |
| `ivm_apply_dl_out` (array slice) | full | | 537,501 | 67,932.8 | 519.5 ps |
| `ivm_apply_ul_out` | full | | 82,868 | 10,997.1 | 841.6 ps |
| `ivm_apply_scale` | full | | 2,809 | 316.8 | 1,332.9 ps |
| `ivm_apply_sinr` | full | | 4,232 | 468.6 | 819.8 ps |
| `ivm_apply_array` (whole array) | layout | | 393,392 | 55,966.8 | 281.2 ps |

The first run of `ivm_apply_column` failed by 604 ps on its enable output,
because `op_valid` fanned out to every product register through a 35-deep
buffer chain. Every column input is now registered at the column edge, which
adds one cycle to the array latency and leaves the cycles per subcarrier
unchanged. A symbol of 192 subcarriers now takes 663, 455 and 239 cycles at
16, 12 and 6 layers (Interface Specification, section 7.8). The synthesis of
the whole weights-only top at the layout preset found `m_axi_rvalid` driving
the 58-bit ring address adder of `ivm_axi_master_fetch` (-155 ps), and adding
both candidate addresses ahead of the handshake left -52.7 ps. The ring entry
address is now added from the registered index, so the read handshake no
longer reaches the adder, and the whole top meets timing (Measured Results
above).

`make pnr` lays out at the layout preset, from the same `syn/config.mk` and
SDC, every piece marked in `syn/pnr_pieces.csv`, and `syn/pnr_report.py`
reads the figures of both corners from the routed design. The pieces below
were laid out to the end. Every net is routed, with no router DRC violation
and no negative setup or hold slack at either corner. The other units, and
the reason for each, are listed by `make pnr-report`. Each piece takes its
core utilization and placement density from its row of the piece table, and
pieces with many ports (`ivm_gram`, `ivm_apply_loader`, `ivm_apply_issue`,
`ivm_vec_lane_slice`) are given a lower utilization so that their pins fit
the die edge. `ivm_proj` is repaired with a 20 ps hold margin, because its
hold paths into the write data pins of the coefficient macro fail at BC only
with the routed parasitics. `ivm_chan_ingest_slice` (in `syn/slices`)
stands for `ivm_chan_ingest`, whose global routing overflowed at the read
data pins of its buffer macros. It is the unit itself with components 0 to
15 of its buffer read path, and it faces its macro columns across one middle
channel (`syn/floorplan`). It is repaired with a 40 ps hold margin, because
the routed clock tree reaches the macro clock pins about 32 ps after the
launching registers and the write data into the entry RAMs failed hold at
BC by 11.7 ps without it. On the present RTL it passed with that margin in
one run, whose steps took 67.7 minutes with a peak of 12.6 GB beside other
runs, as `make pnr-report` gives them. The utilization column below is the final one
after repair. The row of `ivm_job_seq` was measured on the present RTL.
Its flow steps took 57.8 minutes with a peak of 7.8 GB beside other runs.
The rows of `ivm_regs` and `ivm_axil_cdc` were measured on the RTL with the
slot record expiry, `SLOT_TIMEOUT` and the synchronous bus reset of the
register bridge, which the later changes leave alone. Their flow steps took
37.1 and 5.2 minutes with a peak of 7.7 and 0.9 GB beside other runs. The WC setup slack of `ivm_regs` lies on the same path as in
synthesis, from `desc_push_rsp_i` into the adder of `CNT_ERR`. The rows of
`ivm_load` and `ivm_solve_dl_slice` were measured on the RTL with reciprocity
calibration. Their flow steps took 45.5 and 43.1 minutes with a peak of 6.1
and 10.5 GB, as `make pnr-report` gives them, and the run of `ivm_load` was
stopped once in detail routing when the shared machine fell below 3 GB
available and was then resumed from the stopped step. The other pieces were
not laid out again on that RTL. The layout of `ivm_vec_lane_slice` on it was
stopped for lack of time at the start of detail routing.
`ivm_chol_set_slice` (in `syn/slices`) stands for `ivm_chol`, which has
65,109 cells at the layout preset. It is the unit itself with its control,
its Gram read and the downlink set of its datapath, and the uplink set,
which repeats the downlink one on its own regularization term, is cut at the
factor port. `ivm_solve_dl_slice` stands for the rest of `ivm_solve`
(116,693 cells). It is the unit itself with its control, the Gram slots,
both substitution streams and the post unit, with `ivm_chol` left out of
the slice's own file list and replaced by a register model of its ports,
and only the downlink set and 4 of the 16 weight word lanes kept, so its
word shift drives 4 lanes where the unit drives 16.
`ivm_apply_dl_ant_slice` (four antennas of one port of
`ivm_apply_dl_out`) and `ivm_apply_ul_lane_slice` (four lanes of
`ivm_apply_ul_out`) are cut the same way. `ivm_vec_lane_slice` (in
`syn/slices`) stands for the vector engine in layout. It holds two lanes of
one row file quarter, both copies of that quarter in macros and the first
level of the dot-product and power trees. `ivm_apply_row_slice` (also in
`syn/slices`) stands for the apply array with antenna rows 0 to 3 of one
column, their weight, product and combining registers and their part of the
uplink tree.

| Piece | Macros | Cells | Area (um^2) | Utilization | Setup / hold slack, WC | Setup / hold slack, BC | Power WC / BC |
|---|---|---|---|---|---|---|---|
| `ivm_axil_cdc` | | 1,029 | 169 | 47% | 1,489.9 / 60.6 ps | 1,590.9 / 22.3 ps | 0.216 / 0.345 mW |
| `ivm_regs` | | 23,890 | 3,114 | 46% | 279.9 / 81.2 ps | 1,049.0 / 36.4 ps | 2.34 / 3.73 mW |
| `ivm_job_seq` | | 23,485 | 3,406 | 42% | 501.2 / 67.3 ps | 825.6 / 29.1 ps | 8.64 / 13.9 mW |
| `ivm_power_mgr` | | 2,994 | 349 | 45% | 436.8 / 43.4 ps | 451.0 / 31.6 ps | 0.178 / 0.280 mW |
| `ivm_rsqrt` | | 7,352 | 910 | 40% | 954.1 / 61.8 ps | 1,350.5 / 26.6 ps | 10.5 / 17.7 mW |
| `ivm_apply_front` | 9 `fakeregfile_128x64` | 8,424 | 3,663 | 42% | 414.7 / 72.9 ps | 663.3 / 13.0 ps | 20.9 / 21.9 mW |
| `ivm_gram` | | 4,999 | 549 | 27% | 509.3 / 81.7 ps | 793.5 / 37.1 ps | 0.462 / 0.730 mW |
| `ivm_apply_loader` | | 1,520 | 216 | 23% | 671.2 / 67.9 ps | 773.5 / 34.0 ps | 0.466 / 0.747 mW |
| `ivm_apply_scale` | | 2,728 | 323 | 41% | 992.4 / 101.8 ps | 1,359.6 / 49.5 ps | 0.268 / 0.425 mW |
| `ivm_apply_sinr` | | 5,183 | 555 | 48% | 719.4 / 58.8 ps | 798.2 / 26.1 ps | 0.772 / 1.24 mW |
| `ivm_load` | | 16,285 | 2,433 | 41% | 767.8 / 55.2 ps | 818.2 / 21.5 ps | 6.85 / 11.0 mW |
| `ivm_orth` | | 19,035 | 2,528 | 41% | 157.8 / 55.2 ps | 976.3 / 24.9 ps | 13.7 / 22.9 mW |
| `ivm_apply_issue` | | 5,766 | 752 | 31% | 460.3 / 102.2 ps | 685.7 / 45.6 ps | 1.35 / 2.14 mW |
| `ivm_chol_set_slice` (slice of `ivm_chol`) | | 32,882 | 4,400 | 41% | 335.8 / 46.3 ps | 701.4 / 19.0 ps | 22.2 / 37.2 mW |
| `ivm_solve_dl_slice` (slice of `ivm_solve`) | | 35,085 | 4,518 | 41% | 191.5 / 20.2 ps | 1,021.0 / 16.3 ps | 26.5 / 44.3 mW |
| `ivm_chan_ingest_slice` (slice of `ivm_chan_ingest`) | 4 `fakeram7_64x256` | 32,302 | 10,774 | 42% | 526.1 / 89.9 ps | 1,114.4 / 21.7 ps | 14.6 / 20.6 mW |
| `ivm_proj` | 1 `fakeregfile_128x64` | 13,882 | 2,196 | 32% | 34.7 / 49.3 ps | 894.5 / 7.5 ps | 5.47 / 7.57 mW |
| `ivm_vec_lane_slice` (slice of `ivm_vec_engine`) | 18 `fakeregfile_128x64` | 30,621 | 8,694 | 27% | 222.3 / 64.1 ps | 1,034.4 / 29.5 ps | 39.7 / 40.6 mW |
| `ivm_apply_row_slice` (slice of `ivm_apply_column`) | | 25,678 | 3,365 | 41% | 627.7 / 86.8 ps | 1,701.4 / 41.0 ps | 5.91 / 9.74 mW |
| `ivm_apply_dl_ant_slice` (slice of `ivm_apply_dl_out`) | | 29,360 | 3,890 | 41% | 873.2 / 92.9 ps | 1,320.4 / 42.1 ps | 9.21 / 14.7 mW |
| `ivm_apply_ul_lane_slice` (slice of `ivm_apply_ul_out`) | | 22,331 | 3,159 | 41% | 910.8 / 86.6 ps | 1,294.2 / 39.9 ps | 5.73 / 9.14 mW |

The two column clock gates of `ivm_power_mgr` map to `ICGx1_ASAP7_75t_R`
with generated clocks, and `ivm_axil_cdc` carries both clocks and the
register bridge crossings of the SDC.

## Known Issues

The items below are open. Each is listed with its reason.

| Item | Reason |
|---|---|
| Layout | `make pnr` has laid out 21 pieces at the layout preset, those of the layout table. Two are not laid out after two or more attempts each, and `make pnr-report` gives the reason and best figure of each. `ivm_chan_ingest` failed twice: detailed placement of the repair buffers at utilization 30 (DPL-0036), and at utilization 25 with density 0.50 global routing left 109 overflowed edges at the read data pins of its buffer macros (GRT-0116), so it needs a wider channel between those macros, as the macro columns of `ivm_weight_store` give (not tried on it). `ivm_weight_store` (48,543 cells with 18 `fakeram7_256x256`) had four runs. The first stopped in global placement for lack of time and the second was killed there for lack of memory. The third placed its macros in six columns with a channel on each pin side (`syn/floorplan/ivm_weight_store.tcl`) at utilization 30, where the clock tree from a corner pin reached 998 ps at WC and hold repair of the write data ran out of buffers (RSZ-0060, -204.0 ps). The fourth, with the clock pin at the middle of the south edge and utilization 50, passed global routing without overflow with 315.9 ps setup slack at WC, but the first detail routing pass reached 21.6 GB of the 23 GB machine at 60% with 8,339 violations and was stopped. `ivm_axi_master` (38,198 cells with 12 `fakeregfile_128x64`) was stopped in detail routing twice. Its first run at utilization 40 reached 14 GB in the first pass, and its second at utilization 30 and density 0.50 passed global routing with 251.1 ps setup slack at WC, but its first pass left 10,390 violations, most of them on M2, and reached 17.1 GB. The lower utilization did not reduce the violations of the first pass (6,735 in the first run). Both now have a floorplan in `syn/floorplan`. `ivm_weight_store_slice` (bank 0 of the weight store with its side RAM, 26,668 cells and 9 `fakeram7_256x256`) places its macros in two rows by column tile, cuts the rows 5 um from every macro and has clk at the middle of the west edge. It passed global routing without overflow with 682.3 ps setup slack at WC, but its first detail routing pass grows by about 1 GB a minute and was stopped three times when the available memory of the shared machine fell below 3 GB, at 11.6 GB and 20% at the most. The floorplan of `ivm_axi_master` pairs its column tiles back to back and stops the rows 4 um inside the core edge. It was checked through the floorplan step only and not laid out. One piece of 14,000 to 35,000 cells took 44 minutes to 2 hours, with a peak of 5.5 to 15.0 GB (`ivm_vec_lane_slice`) in detail routing, as `make pnr-report` gives them |
| Full-size synthesis | `make synth` of the whole tops at the full preset was not run to the end (the hierarchical run passed 12 GB in an earlier attempt), so the full preset is timed unit by unit and by slices. `make synth-ivm_weight_engine PRESET=FULL` was stopped in ABC after 81 minutes at 5.8 GB. Its vector operation handshake is timed whole by `make synth-ivm_vop_issue_slice PRESET=FULL` (which now fails, see the row below), whose owner select, issue logic and activity logic are copies of the RTL and must follow every change to it. Paths between other units are timed only against the 800 ps port budget of each unit |
| Vector operation handshake timing | `make synth-ivm_vop_issue_slice PRESET=FULL` fails by 349.7 ps at 538 endpoints on the RTL with reciprocity calibration (112.1 ps of slack before it). The worst path runs from `owner_q` through the owner select and the calibration copy select into the row b read address of the row file, and on through the hazard check and `accept` to the read enables of the macros. Most of its 3,013 ps is spent on two nets that the unplaced timing cannot buffer. The read address bit is driven by a `NOR2x1` into 41 pins and 182.7 fF (1,176 ps), and the read enable by an `AND2x2` into 36 macro pins and 180.0 fF (614 ps). Because the copy row has that bit at zero, the copy select (`cal_select` of `ivm_weight_engine`) reduces the bit to a two-input gate, which the timing step can only resize. The copy beat is a `VOP_WRITE` that reads no row, so its row could travel in a request field that the read address does not use, which would take the copy select off this path. That change was not made or timed. The path is also not checked in a placed design |
| Four-state gate-level test | `make gls-test GLS_SIM=icarus` runs `zero_noise` on the weights-only netlist in Icarus from X and fails at 1,923.5 ns with `m_axi_awvalid` unknown. The mapped next-state logic of reset flops does not mask the unreset data of the queues behind them, so 239 reset flops take X in the first cycle after release, although the RTL holds them whatever the data (Ivinghoe-MIMO Formal Verification, section 5). The gate-level test therefore runs on two-state Verilator |
| `CNT_SOLVE_SAT` after a repeated forward pass | the count includes the clipped operations of an uplink forward pass that was then repeated at the set prescale, so a nonzero count does not by itself mean that a weight depends on a clipped lane (Numerics Specification, section 7.4). A separate count of repeats needs a new register |
| Solve lanes outside the stated class | the backward partial sums are bounded only for `cond(An')` below 1023, and the backward rows only while `d_min [An'^-1]_kk` stays below 16 (Numerics Specification, section 7.3). The forward partial sums of an uplink row with a gain have no 18-bit bound, and a pass that clips is repeated without gains. A near-singular group without regularization saturates 5 operations, those of its repeated uplink pass included (`test_top_solve.py` case `saturation_counter`), which `CNT_SOLVE_SAT` counts |
| Repeated uplink forward pass | a group whose uplink forward pass clips a lane is solved once more without row gains, which costs 152 requests and 212 solve cycles at 16 layers. A flat line-of-sight pair of own rows (condition number 3.6, not a Rayleigh channel) clips in every group, so such a slot would take about 2,329 cycles per group. That is within the 2,400 target but above the 2,128 cycles that the one-symbol lead and lag tolerance at 13 to 16 layers needs (Interface Specification, section 7.7), so the slot can be declared late. Without repeats the margin on that tolerance is 11 cycles per group. No group of `make accuracy-tail` saturates a solve operation, so none repeats |
| CI run time | `.ci/run` took 41 minutes against the aim of about half an hour. The tests of `make coverage` took 18.0 minutes and the whole mutation table 11.3 minutes. The longest test calls are `test_top_null_rate.py` (557 s) and `test_weights_rate.py` case `throughput_nulls` (352 s), each a single simulation, and the longest mutant rows take 179 s (row 161), 163 s (row 16, a proof) and 162 s (row 33). On two cores `.ci/run` took 101 minutes against the target of under 100 minutes, on the revision before the two sequencer cases of the dispatch wait were added, with tests running on the remaining cores during part of it. The present revision was not timed on two cores |
| Reciprocity calibration closure | The feature is on main with its tests, proofs, mutant rows and coverage, but the full-preset synthesis of every changed unit and the layout of the changed pieces (`ivm_regs`, `ivm_load`, `ivm_vec_lane_slice`, `ivm_solve_dl_slice`) were not all run on this RTL, so the synthesis and layout rows of those units predate it and the `ID` register stays at release 1.0 (`0x4956_0100`). The wrap of the 8-bit commit count after 256 commits and a commit written in the cycle of a bank assignment are not tested at the top level. The wait of a calibrated prescale for its row copy cannot be reached under the copy rules of the Numerics Specification, section 15, so no test drives it and an assertion checks it. A take carried past a dropped task waits for the next task, so `CAL_STATUS.PENDING` stays set until another descriptor arrives (Interface Specification, section 5.7) |
| Uplink SINR outside the stated class | 0.20 to 0.45 dB at condition numbers 20 and 29 combined with a 20 dB layer power spread, reported by `make accuracy` and not asserted |
| Column clock enable duty at the layout preset | 13.3% and 13.5%, because two columns need two passes at 4 layers. The products alone fill 12.26% of the window, so gating cannot reach 12% with two columns. With both streams at the full-band rate at once the full preset reaches 13.6%, which is measured and not checked, because the full-band rate is read as one stream at a time |
| Slot jump of 65 to 127 slots within `SLOT_TIMEOUT` | a stream that jumps 65 to 127 slots ahead without a pause of `SLOT_TIMEOUT` cycles finds the far slot outside the slot record window, so its bank is released once complete and its first symbol is late with zero output (Interface Specification, section 5.3). At the reset value a real pause of that many slots lasts longer than `SLOT_TIMEOUT`, and the slot after it is served from its own bank (`dv/tests/top/test_top_pause.py`, cases `timeout_*`). Cases `pause_65`, `within_100` and `disabled_100` assert the late zero output of the jump |
| Estimates of a remembered slot | the ingest drains the estimates of a slot that it remembers as abandoned until a descriptor of that slot is pushed, so estimates sent before the push of a slot posted again are drained and the slot leaves as zeros (Interface Specification, section 5.4). A pause of more than twice `SLOT_TIMEOUT` forgets every such slot. A descriptor pushed within about two cycles per queued descriptor after the start of a pause, for a slot that the start of that pause ends, is named again after its push and stays remembered until it is given a bank, so its estimates are drained if they arrive before that. Found by reading the RTL and by a probe of the sequencer outside the test suite, and not covered by a test |
| Slots posted before the start of a pause | the start of a pause ends every slot that software posted before it and that no stream has started (Interface Specification, section 5.2). After a pause of between `SLOT_TIMEOUT` and `SLOT_TIMEOUT` plus the descriptor lead, the slots posted ahead for its end were posted before its start, so they are late and leave as zeros. Release 1.0 served them when their banks were complete. `SLOT_TIMEOUT` must therefore be at least the descriptor lead, and a shorter pause costs the slots posted ahead |
| Weight store writes after a bank changes hands | the weight store and the bank unit take a group write by bank state and slot number alone. When a bank is dropped while groups of its slot are still in the engine and is given to a new slot of the same number before those groups are written (section 4.1, or the start of a pause followed by a descriptor of that number), the old groups are written into it and count towards its completion, so the new slot can complete on old weights. Interface Specification, section 5.4, says that such writes are dropped. Found by a probe of the sequencer outside the test suite, on this RTL and on release 1.0. Not covered by a test, and not mended, because the writes need a tag of the bank's hand-out |
| Dispatch wait in the top-level model | the design accepts a descriptor only once the groups of the descriptor before it have been dispatched (Interface Specification, section 5.1), and the bank that it is then given can differ from the bank free when it reached the head of the queue. The sequencer testbench reports each dispatch to the transaction model in its cycle and checks this, in `dv/tests/job_seq/test_job_seq.py` cases `drop_while_dispatch_waits` and `late_slot_while_head_waits`. The top-level benches take every task as dispatched at once, so their model accepts a descriptor as soon as a bank is free, except after a drop. No top-level case stalls the dispatch and then abandons the slot being dispatched, and such a case would expect the other bank |
| Register bridge clock ratios | the proofs of the bridge allow clock ratios of up to 2 between `clk` and `s_axil_aclk`, and no test runs the register clock near the lower end of its range of the Interface Specification, section 2.1 (no less than one sixth of the `clk` frequency). Below that range the ready bound of section 6 does not hold, and a write accepted while a short core reset arrives can take effect after the reset, as section 2.1 states |
| Held-slot rejection in the weights-only build | because a distance of 128 reads as older, the rule of the Interface Specification, section 4.1, for a slot still held by a bank while not open cannot be reached in this build, and no weights-only test covers it |
| Error cases without a port-level test | the cycle-exact cases of the Interface Specification, section 3.1 (a push into a full queue in the cycle of a take, a W1C or RC write in the cycle of a hardware update), several sources reporting in one cycle and the saturation of the 32-bit counters at 0xFFFF_FFFF are proved by `make formal` on `ivm_regs` with the descriptor queue in both builds, and the full power window on `ivm_power_mgr` (Ivinghoe-MIMO Formal Verification, section 3). The register testbench `dv/tests/regs/test_regs.py` (cases `error_log` and `counters`) places the W1C and RC writes and several sources on one core cycle at the ports of `ivm_regs`. No test does so from the top ports, and no simulation places a push into a full queue in the cycle of a take, so `test_register_errors.py` case `clears_during_events` checks at the top the bounds that follow clears during a run of events. The 32-bit limits are reached only from a state of the proof or, in `test_regs.py`, from counter values forced near the limit, because 2^32 events cannot be reached in a bounded run |
| Formal proof | the two queue-order checks of the intake and the bound of each gain sum run in simulation only, and the 24-bit carry of the sums is a bounded run of 8 steps. The sequencer proof assumes that the apply loader asks for one symbol at a time (Ivinghoe-MIMO Formal Verification, section 2). The register bridge carries a request's fields into the core intact only in a bounded run of 48 steps, checked on bit 0 of each field, and that every accepted request is answered is not proved, only that no request is answered twice and that the ready signals return after a bus reset (Ivinghoe-MIMO Formal Verification, section 3) |
| Coverage | Verilator 5.052 never counts the branch of an if statement in a function that ends in return, so nine clamp lines and five if arms of `ivm_chol`, `ivm_gram`, `ivm_solve_post` and `ivm_vec_lane` read 0 whatever the stimulus. They are excluded in `dv/coverage/exclusions.txt` with the test that runs each, and the weight clamp at -2048 is run by no test. The clamps of the same kind in `ivm_proj` (row shift) and `ivm_solve` (row gain) read 0 for the same reason and are not excluded. Five lines of `ivm_apply_buffer`, `ivm_apply_front` and `ivm_weight_engine`, three branch arms of `ivm_apply_buffer` and `ivm_weight_engine` and the Gram wait cover point cannot be reached by any input and are excluded with the argument. Both arms of a ternary or if whose condition is a parameter read 0, because Verilator folds it and counts it only at the initial evaluation, so 18 such arms are excluded. Verilator gives case items and the head of an else-if chain line points and no branch points, so those decisions are measured only by the line figure. The plain statements of `always_comb` blocks are not counted, because Verilator counts them only at the first evaluation |

## Tools

Tests use cocotb 2.1 with cocotbext-axi on Verilator, with NumPy and SciPy
for the float64 reference.
