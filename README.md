# Ivinghoe-MIMO

Ivinghoe-MIMO is a coordinated-beamforming precoder and detector for a TDD
massive-MIMO radio unit, written in SystemVerilog. For every group of four
resource blocks it forms regularized zero-forcing downlink weights and MMSE
uplink weights for up to 16 own-cell layers on 64 antennas, through a Gram
matrix and a Cholesky factorization in fixed point with a block exponent per
group. The inline build applies the weights to the layer and antenna sample
streams with a 384-MAC array.

```
 s_axil ──> ivm_axil_cdc ──> ivm_regs ─────────────────────────────────> irq
                               │ descriptors, control, status
                           ivm_job_seq ─── bank control ───┐
                               │ groups                    │
 s_chan ──> ivm_chan_ingest ──> ivm_weight_engine ──> ivm_weight_store (2 banks)
            4-group buffer      ivm_load  ivm_gram          │ serving bank
                                ivm_solve (ivm_chol,        v
                                  ivm_rsqrt)          ivm_apply_array
                                ivm_vec_engine          s_layer ──> m_ant[0..7]
                                                        s_ant[0..7] ──> m_layer
```

## Features

The inline build (`ivm_top`) contains the following.

- AXI4-Lite registers on their own clock, with interrupts, a sticky error log
  with its first-error record, counters and a 16-deep descriptor queue.
- Per-slot descriptors with ordering checks, slot closing, two weight banks,
  a bank pointer per stream, the atomic swap at each stream's first symbol of
  a slot, late-slot handling with one fallback bank for both streams, and
  bank release by declared symbol counts.
- A 512-bit channel stream with group matching that mutes only lost groups,
  block-exponent normalization and a four-group buffer.
- A weight engine with 64 complex MAC lanes: Gram matrix, interleaved
  Cholesky factorizations with a pivot floor, substitutions for both weight
  sets, per-layer and common antenna-power normalization, 12-bit weights
  with a per-group exponent, and the MMSE gains for the SINR estimate.
- An apply array of 64 x 6 complex MACs shared group by group between the
  downlink and uplink streams, with saturation counters, a symbol watchdog
  and the per-layer SINR estimate on the last beat of every uplink symbol.

Two presets are built from one configuration struct: `CFG_FULL` (64
antennas, 16 layers) and `CFG_LAYOUT` (16 antennas, 4 layers).

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ivinghoe-MIMO Interface Specification: ports, registers, descriptors, slot and bank rules, resets, apply array |
| doc/numerics.rst | Ivinghoe-MIMO Numerics Specification: formats, rounding, vector engine operations, Cholesky, solve |
| doc/design_review.rst | review findings, their fixes and the tests that cover them |
| include/ivm_regs.h | C register header |
| dv/mutants/table.csv | deliberate test bugs of the mutation runs |

## Running

The test command is `make ci`, which runs the targets below. `.ci/run`
installs the Python packages of `dv/requirements.txt` into a private
environment and calls it. Verilator 5.052, slang, Yosys with read_slang and
GCC must be on the path.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both presets of `ivm_top` |
| `make test` | every cocotb test in `dv/tests`, four in parallel |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the rows of `dv/mutants/table.csv`, each on a copy of `rtl/` |
| `make formal` | bounded SymbiYosys proof of the job sequencer (outside CI) |
| `make synth`, `make synth-<unit>` | OpenROAD flow synthesis and slow-corner timing (outside CI, needs `FLOW_HOME`) |

## Measured Results

The figures below were measured by the tests named, which `make test` runs.

| Figure | Measured | Target | Test |
|---|---|---|---|
| Weight throughput, 64 antennas, 16 layers, empty nulling set | 1,083 cycles per group at the top level, 1,140 at the engine | 2,400 (with 8 nulls) | `dv/tests/engine/test_engine.py`, `dv/tests/vec_smoke/test_vec_weight_engine.py` |
| Last estimate to a complete slot | 6,162 cycles | 184,320 | `dv/tests/engine/test_engine.py` |
| Downlink output EVM against float64 | -55.7 dB | at most -40 dB | `dv/tests/engine/test_engine.py` |
| Uplink post-combining SINR against float64 at 20 dB SNR | within 0.03 dB | within 0.3 dB | `dv/tests/engine/test_engine.py` |
| Apply array, cycles per subcarrier at 16, 12, 6 layers | 3, 2, 1 | 3 at 16 layers | `dv/tests/apply/test_apply.py` |
| Column enable duty, 4 layers, quarter of groups, full preset | 6.9% downlink, 7.3% uplink | at most 12% | `dv/tests/apply/test_apply.py` |
| Column enable duty, same load, layout preset | 12.8% downlink, 13.0% uplink | at most 12% | `dv/tests/apply/test_apply.py` (known issue) |

Accuracy was measured on random Rayleigh channels with condition number
below 30 and equal layer powers.

## Known Issues

The items below are open. Each is listed with its reason.

| Item | Reason |
|---|---|
| Orthonormalizer, projection, rank detection and collapse flags are not built | A descriptor with a nonzero `null_mask` is rejected, so no weights are written without their nulls. The null-depth target and the 2,400-cycle figure with 8 nulls are not measured |
| Power manager and weights-only build (`ivm_top_weights`, AXI4 master) are not built | later work in the build order |
| Column enable duty at the layout preset is 12.8% and 13.0% | two columns need two passes at 4 layers; the full preset meets 12% |
| Uplink accuracy falls with unequal layer powers | one exponent per group for the 12-bit uplink weights costs 1.2 dB of SINR at an 18 dB spread between layers (measured outside CI, not asserted) |
| Weight accuracy on ill-conditioned groups | 18-bit factors and rows gave about -16 dB weight error at cond(H) = 30 with light regularization in one run outside CI |
| Timing is not signed off | `make synth` at full size and `make pnr` have not been run. `make synth-<unit>` at the layout preset met 2,713 ps on every unit timed except `ivm_apply_array`, which misses by 5.5 ps on a port-to-port path from the watchdog compare to `s_ant_tready`; `ivm_weight_engine` as a whole was not timed |
| Coverage target is not run | it joins CI once every unit runs at the top level |
| Formal proof is bounded at 40 cycles | it cannot reach the 64-slot record window of the sequencer |
| Mutant rows 4 and 8 are waived | row 4 changes a flag only while every read of it is masked, and row 8 a reset value that is loaded before any use. Rows 16 and 24 are proved equivalent with Yosys's equivalence passes, because eqy's SAT strategy did not finish on them |
| `ivm_chol` has no boundary of its own in the Numerics Specification | its testbench drives it through `ivm_solve` |
| A bank written for a slot that both streams skip is held until it completes | it is not abandoned, which delays the next slot's bank |

## Tools

Tests use cocotb 2.1 with cocotbext-axi on Verilator, with NumPy and SciPy
for the float64 reference.
