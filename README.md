# Ivinghoe-MIMO

Ivinghoe-MIMO is a coordinated-beamforming precoder and detector for a TDD
massive-MIMO radio, written in SystemVerilog. For every group of four resource
blocks it orthonormalizes the channels of up to 8 protected neighbor-cell
users, projects them out of the own-cell channels, and forms regularized
zero-forcing downlink weights and MMSE uplink weights for up to 16 own-cell
layers on 64 antennas, through a Gram matrix and a Cholesky factorization in
fixed point with a block exponent per group. Both weight sets therefore place
nulls toward the protected users.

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
  streams have passed, and a 64-slot record window.
- A 512-bit channel stream with group matching that mutes only lost groups,
  block-exponent normalization and a four-group buffer.
- A weight engine on 64 complex MAC lanes: modified Gram-Schmidt with one
  re-orthogonalization pass and rank detection, projection with collapse
  flags, the Gram matrix, interleaved Cholesky factorizations with a pivot
  floor, substitutions for both weight sets, per-layer and common
  antenna-power normalization, 12-bit weights with one downlink exponent per
  group and one uplink exponent per layer, and the MMSE gains for the SINR
  estimate.
- An apply array of 64 x 6 complex MACs shared group by group between the
  downlink and uplink streams, with saturation counters, a symbol watchdog
  and the per-layer SINR estimate on the last beat of every uplink symbol.
- A power manager with a clock gate per apply-array column and per engine
  unit, operand isolation of idle columns, chip-select gating of the weight
  store, and enable counters in the registers.
- In the weights-only build, an AXI4 512-bit master with a descriptor ring and
  doorbell, bursts that never cross 4 KB, up to 8 writes outstanding, a
  status record per slot, abort of a slot on an AXI error response, and a
  stop request that quiets the port before a reset.

Two presets are built from one configuration struct: `CFG_FULL` (64
antennas, 16 layers) and `CFG_LAYOUT` (16 antennas, 4 layers).

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ivinghoe-MIMO Interface Specification: ports, registers, descriptors, slot and bank rules, resets, apply array, power management, weights-only build |
| doc/numerics.rst | Ivinghoe-MIMO Numerics Specification: formats, rounding, vector engine operations, neighbor basis, projection, Cholesky, solve |
| doc/design_review.rst | review findings, their fixes and the tests that cover them |
| include/ivm_regs.h | C register header |
| dv/mutants/table.csv | deliberate test bugs of the mutation runs |

## Running

The test command is `make ci`, which runs lint, test, elab and mutants.
`.ci/run` installs the Python packages of `dv/requirements.txt` into a
private environment and calls it. Verilator 5.052, slang, Yosys with
read_slang, Verible and GCC must be on the path.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both presets of both builds, and the Verible format check of `rtl/` |
| `make format` | formats `rtl/` with the flags in `verible.flags` |
| `make test` | every cocotb test in `dv/tests` not marked long, four in parallel |
| `make elab` | Yosys reads both builds at both presets and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the rows of `dv/mutants/table.csv`, each on a copy of `rtl/` |
| `make test-long` | further random seeds (outside CI) |
| `make test-full-slot` | three slots of 68 groups with 16 layers, 8 nulls and both streams at the full-band rate (outside CI, about 18 to 25 minutes) |
| `make accuracy` | the whole accuracy sweep against float64 (outside CI) |
| `make formal` | bounded SymbiYosys proof of the job sequencer (outside CI) |
| `make synth`, `make synth-<unit>` | OpenROAD flow synthesis and slow-corner timing of both builds at full size, or of one unit (outside CI, needs `FLOW_HOME`) |

## Measured Results

The figures below were measured by the tests and targets named. Those in
`dv/tests` without a long marker run in `make test`.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| Weight throughput, 64 antennas, 16 layers, 8 nulls | 2,035 cycles per group | at most 2,400 | `dv/tests/top_null/test_top_null_rate.py` |
| Weight throughput, same, empty nulling set | 1,083 cycles per group | | `dv/tests/engine/test_weight_engine.py` (`weight_engine_rate`) |
| Last estimate to a complete slot, 8 nulls | 10,858 cycles | at most 184,320 | `dv/tests/top_null/test_top_null_rate.py` |
| Weights-only build, 64 antennas, 16 layers, memory latency 50 to 200 cycles with random stalls | 2,034 cycles per group with 8 nulls, 1,082 without | at most 2,400 | `dv/tests/top_weights/test_weights_rate.py` |
| Null depth, 1 to 8 nulls, Rayleigh and shaped to condition number 29 | -52.6 dB worst (layout preset -56.5 dB) | at most -30 dB | `dv/tests/top_null/test_top_null.py` (`null_depth`) |
| Basis error, largest entry of Q^H Q - I | 7.4e-5 | bound 2.4e-4 (Numerics Specification, section 13.6) | every `dv/tests/top_null` case |
| Downlink EVM against float64, condition numbers 3 to 29, 0 to 30 dB | -41.5 dB worst without nulls, -43.5 dB with 8 nulls | at most -40 dB | `make accuracy` |
| Uplink SINR against float64 at 20 dB SNR | within 0.27 dB with 8 nulls; without nulls 0.316 dB at condition number 29 with one weak direction and at most 0.054 dB elsewhere; 0.045 dB with layer power spreads up to 20 dB | within 0.3 dB | `make accuracy` |
| Null depth in the accuracy sweep, 8 nulls | -40.0 dB worst | at most -30 dB | `make accuracy` |
| Apply array, cycles per subcarrier at 16, 12, 6 layers | 3, 2, 1 | 3 at 16 layers | `dv/tests/apply/test_apply.py` |
| Column clock enable duty, 4 layers, quarter of groups, full preset | 7.0% downlink, 7.4% uplink, 7.3% in TDD | at most 12% | `dv/tests/top_power/test_top_power.py` (`column_duty`) |
| Column clock enable duty, same load, layout preset | 12.9% downlink, 13.2% uplink | at most 12% | `dv/tests/top_power/test_power_layout.py` (known issue) |
| Full slot run: margin of the reused bank before its first symbol | 16,837 cycles, no late slot, every subcarrier once and in order (17 minutes) | complete before the first symbol | `make test-full-slot` |

The accuracy sweep runs on the weight engine over 264 groups: channels
shaped to condition numbers of about 3, 10, 20 and 29 (also with one weak
direction), downlink regularization for 0 to 30 dB SNR, 0 and 8 nulls, and
uplink layer power spreads of 10 and 20 dB. A short seed set of it runs in
`make test`. The null-depth tests also assert the accuracy targets on their
own groups.

Synthesis at the slow corner (2,713 ps) was run unit by unit with
`make synth-<unit>`. The whole weight engine was timed at the layout preset
on the RTL with the nulling path and the power manager, before the numerics
change of the solve was merged.

| Unit | Preset | Cells | Worst setup slack |
|---|---|---|---|
| `ivm_axi_master` | full | 32,843 | 767.6 ps |
| `ivm_axi_master` | layout | 31,938 | 780.2 ps |
| `ivm_power_mgr` | full | 3,123 | 516 ps |
| `ivm_solve` | layout | not recorded | 191.8 ps |
| `ivm_apply_front` | layout | not recorded | 824.0 ps |
| `ivm_apply_array` (before the watchdog change) | layout | 388,780 | 11.35 ps |
| `ivm_weight_engine` (whole, 19 `fakeregfile_128x64` macros, 51,653 um^2) | layout | 363,107 | 124.1 ps |

## Known Issues

The items below are open. Each is listed with its reason.

| Item | Reason |
|---|---|
| Full-size synthesis and layout | `make synth` of `ivm_top` at the full preset did not finish in two attempts. Flat, the mapping of `ivm_weight_engine` alone ran 70 minutes without finishing. With the hierarchy kept, the whole top grew past 12 GB in its coarse pass and was stopped to protect the machine. The best figures are the per-unit runs of the table above. `make pnr` has not been run |
| Timing of the apply array after the watchdog change | the expiry is now decided a cycle ahead and `ivm_apply_front` alone gains 101 ps on that path, but `make synth-ivm_apply_array` was not rerun to completion |
| Solve saturation on three review channels | `dv/tests/engine/test_saturation_cases.py` cases `prescale`, `forward` and `backward` are bit-exact with the model but miss the accuracy target (-20.9, -21.2 and -12.8 dB uplink weight error), because an 18-bit lane of the solve saturates (Numerics Specification, section 7). The fix of the review (a prescale by `2^p` and more backward headroom) is not built |
| Projection of full-scale line-of-sight rows | a projected lane can exceed 18 bits and saturate, which fills the null to about -23 dB (found by reasoning and a float model, not run on the RTL) |
| Uplink SINR at condition number 29 with one weak direction | 0.316 dB from float64 against 0.3 dB (`make accuracy`, strict xfail; the CI seed gives 0.306 dB). Outside the stated class (shaped condition number 20 to 29 combined with a 20 dB layer power spread) the loss is 0.33 to 1.57 dB, measured outside the repository |
| Null depth with weak neighbor rows | with one block exponent per group, neighbor rows 48 dB below the own rows give -30.1 dB and 60 dB below give about -24 dB (`test_top_null.py` case `extreme_exponents` logs it without asserting) |
| Column clock enable duty at the layout preset | 12.9% and 13.2%: two columns need two passes at 4 layers. With both streams at the full-band rate at once (downlink lead and uplink lag overlapping) the full preset reaches 13.3%, which is measured and not checked, because the full-band rate is read as one stream at a time |
| SINR estimate across descriptors | the gain and error sums are indexed by active layer, so a slot whose descriptors carry different `own_mask` blends users in one lane. A lane with `ul_noise` 0 reports `0x80` |
| Power counters after 2^32 cycles | `PM_WINDOW` saturates while the column and unit counters go on, so a duty read over more than 11.6 s is wrong |
| Weights-only build after a pause of 128 slots | the sequencer now accepts the far slot, but the task-order assertion of `ivm_chan_ingest` then fires (found in a scratch run, not committed as a test). The master infers accepted descriptors from the fall of the queue level. `ivm_axi_master_write.sv` holds 706 lines of logic |
| Weights-only tests | nulled weights are checked for rate, status and rank only, not word by word. Rejected descriptors in the ring, DECERR, several failing beats in one read burst and the stop sequence followed by a reset with memory not reset are not tested |
| Coverage and formal are not in CI | every unit now runs at the top level, so CI should add `make coverage` and `make formal`. No coverage target exists yet, and `make formal` (about 5 to 12 minutes) runs outside CI |
| CI time | `make lint`, `make test` and `make elab` took about 13 minutes together with four test workers on a loaded machine (`make test` 9.6 minutes), against the ten minutes that CI aims at |
| Formal proof is bounded at 40 cycles | it cannot reach the 64-slot record window, and the weights-only mode of the sequencer is not in the proof |
| Mutant rows 4 and 8 are waived | row 4 changes a flag only while every read of it is masked, and row 8 a reset value that is loaded before any use. Rows 16 and 24 are proved equivalent with Yosys's equivalence passes |
| Weight store checks that cannot be driven from the top | a write into a complete bank or with a wrong slot at a chosen time, a side write in the same cycle as a clear, and the 24-bit gain wrap are no longer tested, because the weight store has no testbench of its own |

## Tools

Tests use cocotb 2.1 with cocotbext-axi on Verilator, with NumPy and SciPy
for the float64 reference.
