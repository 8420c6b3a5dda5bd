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
  streams have passed, a 64-slot record window that a stream leaves by
  starting a slot far from its own, and one take response for every
  descriptor, in order.
- A 512-bit channel stream with group matching that mutes only lost groups,
  block-exponent normalization of the own rows, a shift of its own for every
  neighbor row, and a four-group buffer.
- A weight engine on 64 complex MAC lanes: modified Gram-Schmidt with one
  re-orthogonalization pass and rank detection, projection with a guard and
  a row shift and with collapse flags, the Gram matrix, interleaved Cholesky
  factorizations with a pivot floor, substitutions for both weight sets with
  a prescale chosen per group and a saturation counter, per-layer and common
  antenna-power normalization, 12-bit weights with one downlink exponent per
  group and one uplink exponent per layer, and the MMSE gains for the SINR
  estimate.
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

| Document | Contents |
|---|---|
| doc/interface.rst | Ivinghoe-MIMO Interface Specification: ports, registers, descriptors, slot and bank rules, resets, apply array, power management, weights-only build |
| doc/numerics.rst | Ivinghoe-MIMO Numerics Specification: formats, rounding, vector engine operations, neighbor basis, projection, Cholesky, solve |
| doc/verification.rst | Ivinghoe-MIMO Formal Verification: formal models, environment, properties and results |
| doc/design_review.rst | review findings, their fixes and the tests that cover them |
| include/ivm_regs.h | C register header |
| dv/mutants/table.csv | deliberate test bugs of the mutation runs |
| dv/coverage/exclusions.txt | lines and cover points left out of the coverage figures, each with its reason |

## Running

The test command is `make ci`, which runs lint, test, elab, the CI set of the
mutant rows, formal and coverage. `.ci/run` installs the Python packages of
`dv/requirements.txt` into a private environment and calls it. Verilator
5.052 with `verilator_coverage`, slang, Yosys with read_slang, SymbiYosys with
its solvers, Verible and GCC must be on the path.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both presets of both builds, and the Verible format check of `rtl/` |
| `make format` | formats `rtl/` with the flags in `verible.flags` |
| `make test` | every cocotb test in `dv/tests` not marked long, four in parallel |
| `make elab` | Yosys reads both builds at both presets and checks for latches, loops, undriven and multiply driven nets |
| `make mutants-ci` | the CI set of `dv/mutants/table.csv` (column `ci`), each row on a copy of `rtl/` |
| `make mutants` | every row of `dv/mutants/table.csv` (outside CI) |
| `make formal` | SymbiYosys: induction proofs of the job sequencer in both builds, the descriptor FIFO order and the bank rules of the weight store and apply loader, a bounded run of the weight store sums, and covers of every antecedent. Fails on an undecided proof or an unreached cover |
| `make coverage` | line, branch and toggle coverage of `rtl/` and the cover points of `dv/coverage` over the tests of `make test`. Fails on a file under 90% of its counted lines, an unhit cover point or a stale exclusion |
| `make test-long` | further random seeds (outside CI) |
| `make test-full-slot` | three slots of 68 groups with 16 layers, 8 nulls and both streams at the full-band rate (outside CI) |
| `make accuracy` | the whole accuracy sweep against float64, with the reported points outside the stated channel class (outside CI) |
| `make synth`, `make synth-<unit>`, `make synth-full-units` | OpenROAD flow synthesis and slow-corner timing of both builds, of one unit, or of every unit and array slice at the full preset (outside CI, needs `FLOW_HOME`) |
| `make gls` | the top-level test `zero_noise` of the weights-only build on its synthesized netlist in Verilator, and its reset from X in Icarus with every control output checked (outside CI, needs the netlist of `make synth-ivm_top_weights PRESET=LAYOUT`). `make gls-reset GLS_TOP=ivm_top` runs the reset check on the inline netlist |
| `make pnr` | layout of each piece of `syn/pnr_pieces.csv` at the layout preset through the stock flow at both corners, then the summary of `syn/pnr_report.py` (outside CI, needs `FLOW_HOME`) |

## Measured Results

The figures below were measured by the tests and targets named. Those in
`dv/tests` without a long marker run in `make test`.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| Weight throughput, 64 antennas, 16 layers, 8 nulls | 2,080 cycles per group | at most 2,400 | `dv/tests/top_null/test_top_null_rate.py` |
| Weight throughput, same, empty nulling set | 1,112 cycles per group | | `dv/tests/engine/test_weight_engine.py` (`weight_engine_rate`) |
| Last estimate to a complete slot, 8 nulls | 11,093 cycles | at most 184,320 | `dv/tests/top_null/test_top_null_rate.py` |
| Weights-only build, 64 antennas, 16 layers, memory latency 50 to 200 cycles with random stalls | 2,079 cycles per group with 8 nulls, 1,111 without | at most 2,400 | `dv/tests/top_weights/test_weights_rate.py` |
| Null depth, 1 to 8 nulls, Rayleigh and shaped to condition number 29 | -49.5 dB worst (layout preset -55.2 dB) | at most -30 dB | `dv/tests/top_null/test_top_null.py` (`null_depth`) |
| Null depth, neighbor rows 60 dB below to 36 dB above the own rows, group exponents 31 and -46 | -54.3 dB worst (layout preset -58.4 dB) | at most -30 dB | `dv/tests/top_null/test_top_null.py` (`extreme_exponents`) |
| Null depth, full-scale line-of-sight own rows with neighbors close to them | -51.8 dB worst, largest projected lane 73,729 of 131,072 (layout preset -36.2 dB) | at most -30 dB | `dv/tests/top_null/test_top_null.py` (`line_of_sight`) |
| Basis error, largest entry of Q^H Q - I | 1.3e-4 with weak neighbor rows beside a flat full-scale row, 8.7e-5 in every other case (layout preset 6.5e-5) | bound 2.4e-4 (Numerics Specification, section 13.6) | every `dv/tests/top_null` case |
| Largest lane of a basis removal, spike neighbors removed from full-scale rows, 8 nulls | 100,499 (layout preset 53,803), no saturated operation | below 2^17 (Numerics Specification, section 13.1) | `dv/tests/top_null/test_top_null.py` (`basis_edges`) |
| Null depth, full-scale neighbor rows 1.2 times above the rank threshold, in pairs and in a chain, 8 nulls | -50.8 dB worst (layout preset -56.8 dB), every direction kept | at most -30 dB | `dv/tests/top_null/test_top_null.py` (`basis_edges`) |
| Neighbor rows of 0 and 1, 87 to 90 dB below a flat full-scale neighbor row, 8 nulls | downlink weight error -51.0 dB, uplink SINR within 0.085 dB of float64, null depth -48.2 dB worst (layout preset -59.4 dB, 0.011 dB, -53.5 dB) | at most -40 dB, within 0.3 dB, at most -30 dB | `dv/tests/top_null/test_top_null.py` (`weak_neighbor_rows`) |
| Downlink EVM against float64, condition numbers 3 to 29, 0 to 30 dB | -42.4 dB worst without nulls, -44.3 dB with 8 nulls | at most -40 dB | `make accuracy` |
| Uplink SINR against float64 at 20 dB SNR | 0.344 dB with 8 nulls (known issue) and 0.281 dB without at condition number 29 with one weak direction, at most 0.207 dB elsewhere, 0.134 dB with layer power spreads up to 20 dB | within 0.3 dB | `make accuracy`, short seed set in `make test` |
| Uplink SINR outside the stated class (condition numbers 20 and 29 with a 20 dB layer power spread) | 0.52 to 1.73 dB, downlink EVM down to -38.8 dB | reported, not asserted | `make accuracy` |
| Null depth in the accuracy sweep, 8 nulls | -40.6 dB worst | at most -30 dB | `make accuracy` |
| Solve saturation channels (prescale, forward, backward) | accuracy targets met, no saturated solve operation, `CNT_SOLVE_SAT` reads 0 | at most -40 dB weight error | `dv/tests/engine/test_saturation_cases.py`, `dv/tests/top_null/test_top_solve.py` |
| Uplink error by stage, condition number 29 with one weak direction | block normalization below 0.001 dB, factor 0.067 dB, substitutions 0.270 dB, 12-bit weights 0.281 dB | | `dv/tests/engine/test_error_terms.py` |
| Full slot run: margin of the reused bank before its first symbol | 13,796 cycles, no late slot, every subcarrier once and in order (24 minutes) | complete before the first symbol | `make test-full-slot` |
| Apply array, cycles per subcarrier at 16, 12, 6 layers | 3, 2, 1 | 3 at 16 layers | `dv/tests/apply/test_apply.py` |
| SINR estimate, two descriptors with different `own_mask` in one slot, 20 dB | reported code within 0.21 dB of float64, sums within 0.05 dB, shared lane `0x80` | | `dv/tests/top_apply/test_top_apply.py` (`sinr_two_descriptors`) |
| Column clock enable duty, 4 layers, quarter of groups, full preset | 7.3% downlink, 7.7% uplink, 7.6% in TDD | at most 12% | `dv/tests/top_power/test_top_power.py` (`column_duty`) |
| Column clock enable duty, same load, layout preset | 13.3% downlink, 13.5% uplink | at most 12% | `dv/tests/top_power/test_power_layout.py` (known issue) |
| Power counters at a full window | every counter holds, 1,510 cycles against the model with 8-bit counters | | `dv/tests/top_power/test_power_counters.py` |
| Gate-level test, weights-only netlist at the layout preset (477,255 cells) | `zero_noise` passes, every record word equal to the model | passes | `make gls` (`gls-test`) |
| Reset from X in Icarus, same netlist | 17 control outputs known and the request outputs low in each of the 1,000 cycles after release | every control output known | `make gls` (`gls-reset`) |
| Reset from X in Icarus, inline netlist at the layout preset (851,844 cells) | 20 control outputs known and the valid outputs low in each of the 1,000 cycles after release | every control output known | `make gls-reset GLS_TOP=ivm_top` |
| Formal proofs | every property proved (k-induction depth 3 to 5, PDR), bounded run of the sums 8 steps, every cover reached, 81 s wall at a light load (478 s at a load average near 30) | | `make formal` |
| Line coverage | every RTL file at least 90% of its counted lines, 96.9% of 4,970 lines hit before exclusions | at least 90% per file | `make coverage` |
| Cover points | every point hit except the Gram wait of `ivm_weight_engine`, which no input can reach, and the layer-by-pass cross bins that no preset can reach | every point hit | `make coverage` |
| Toggle coverage | 85.5% of all toggle points | | `make coverage` |
| CI run time on this 8-core machine | 26.9 minutes for the whole of `.ci/run` on a clean clone with an empty HOME, of which `make test` 6.9 minutes, the CI set of mutant rows 3.8 minutes, `make formal` 67 seconds and the tests of `make coverage` 12.4 minutes, while one synthesis ran beside it | about 30 minutes | `.ci/run` |
| Mutant rows | 148 rows: 130 killed, 9 proved equivalent, 2 waived, 7 survive (known issue). The CI set of 34 rows runs in 5.3 minutes with four jobs | every row killed, equivalent or waived | `make mutants`, `make mutants-ci` |

The accuracy sweep runs on the weight engine over 288 groups, with the rows
normalized as the ingest does: channels shaped to condition numbers of about
3, 10, 20 and 29 (also with one weak direction), downlink regularization for
0 to 30 dB SNR, 0 and 8 nulls, and uplink layer power spreads of 10 and 20 dB.
264 groups are asserted and 24 outside the stated class are reported. A short
seed set of it runs in `make test`. The null-depth tests also assert the
accuracy targets on their own groups.

Synthesis at the slow corner (2,713 ps), with the port delays of
`syn/constraints.sdc`, was run unit by unit with `make synth-<unit>
PRESET=FULL` on the RTL of this release. Every unit meets timing, so the
figure below is the worst setup slack of the unit. The two arrays are timed
as their repeated slices. `ivm_apply_column` is one column of the apply array
with its 64 antennas and its uplink tree, and `ivm_apply_dl_out` holds the
downlink output trees over the 6 columns. `ivm_vec_slice` (in `syn/slices`)
stands for the vector engine: its 64-lane dot-product and power trees, one
lane and both read copies of one row file quarter.

| Unit | Preset | Macros | Cells | Area (um^2) | Worst setup slack |
|---|---|---|---|---|---|
| `ivm_axil_cdc` | full | | 792 | 146.2 | 1,539.1 ps |
| `ivm_regs` | full | | 11,954 | 1,797.2 | 1,193.8 ps |
| `ivm_job_seq` | full | | 23,218 | 3,233.2 | 812.4 ps |
| `ivm_chan_ingest` | full | 8 `fakeram7_256x256` | 39,869 | 27,494.9 | 1,002.3 ps |
| `ivm_power_mgr` | full | | 3,203 | 422.8 | 531.9 ps |
| `ivm_weight_store` | full | 138 `fakeram7_256x256` | 112,678 | 397,222.5 | 868.2 ps |
| `ivm_load` | full | | 16,064 | 2,306.9 | 1,505.7 ps |
| `ivm_orth` | full | | 19,485 | 2,484.0 | 569.6 ps |
| `ivm_proj` | full | 1 `fakeregfile_128x64` | 13,825 | 2,142.6 | 404.9 ps |
| `ivm_gram` | full | | 4,679 | 542.2 | 795.1 ps |
| `ivm_chol` | full | 8 `fakeregfile_128x64` | 73,737 | 11,702.0 | 596.4 ps |
| `ivm_solve` | full | 14 `fakeregfile_128x64` | 116,088 | 18,632.3 | 156.4 ps |
| `ivm_rsqrt` | full | | 7,726 | 914.5 | 1,145.0 ps |
| `ivm_vec_slice` (vector engine slice) | full | 18 `fakeregfile_128x64` | 60,978 | 14,569.4 | 176.1 ps |
| `ivm_axi_master` | full | 12 `fakeregfile_128x64` | 38,598 | 8,796.9 | 520.7 ps |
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
the 58-bit ring address adder of `ivm_axi_master_fetch` (-155 ps). Both
candidate addresses are now added in the RTL ahead of the handshake, which
brought the path to -52.7 ps (known issue).

`make pnr` lays out at the layout preset, from the same `syn/config.mk` and
SDC, every piece marked in `syn/pnr_pieces.csv`, and `syn/pnr_report.py`
reads the figures of both corners from the routed design. The pieces below
were laid out to the end. Every net is routed, with no router DRC violation
and no negative setup or hold slack at either corner. The other units, and
the reason for each, are listed by `make pnr-report`.

| Piece | Macros | Cells | Area (um^2) | Utilization | Setup / hold slack, WC | Setup / hold slack, BC | Power WC / BC |
|---|---|---|---|---|---|---|---|
| `ivm_axil_cdc` | | 1,029 | 169 | 47% | 1,474.6 / 61.2 ps | 1,589.0 / 25.1 ps | 0.217 / 0.346 mW |
| `ivm_regs` | | 15,451 | 2,071 | 46% | 1,137.2 / 75.1 ps | 1,443.5 / 34.2 ps | 1.73 / 2.75 mW |
| `ivm_job_seq` | | 23,367 | 3,349 | 42% | 630.1 / 74.3 ps | 822.8 / 33.0 ps | 8.65 / 13.9 mW |
| `ivm_power_mgr` | | 2,994 | 349 | 45% | 436.8 / 43.4 ps | 451.0 / 31.6 ps | 0.178 / 0.280 mW |
| `ivm_rsqrt` | | 7,352 | 910 | 40% | 954.1 / 61.8 ps | 1,350.5 / 26.6 ps | 10.5 / 17.7 mW |
| `ivm_apply_front` | 9 `fakeregfile_128x64` | 8,424 | 3,663 | 42% | 414.7 / 72.9 ps | 663.3 / 13.0 ps | 20.9 / 21.9 mW |

The two column clock gates of `ivm_power_mgr` map to `ICGx1_ASAP7_75t_R`
with generated clocks, and `ivm_axil_cdc` carries both clocks and the
register bridge crossings of the SDC.

## Known Issues

The items below are open. Each is listed with its reason.

| Item | Reason |
|---|---|
| Layout | `make pnr` laid out the 6 units of the layout table at the layout preset. The other units are listed with their reasons by `make pnr-report`. Most were not laid out for lack of time, because one piece takes 3 to 55 minutes on this machine and only one layout runs at a time. `ivm_weight_store` (48,543 instances at the layout preset) was stopped in global placement, and `ivm_axi_master` (42,869 instances) in its first detail routing pass, which had reached 14 GB with 6,735 violations open. The one run of `ivm_chan_ingest` (42,860 instances) stopped in global routing, because detailed placement could not place the repair buffers (DPL-0036). The array slices `ivm_apply_column` and `ivm_vec_slice` are over 40,000 cells at the layout preset, and no smaller slice of them was laid out |
| Full-size synthesis | `make synth` of the whole tops at the full preset was not run to the end (the hierarchical run passed 12 GB in an earlier attempt), so the full preset is timed unit by unit and by the array slices. A path that runs through logic of two units is timed only against the 800 ps port budget of each, so it is covered when the two port slacks add up to at least 863 ps. The vector operation handshake of `ivm_weight_engine` (request, owner select, hazard and accept logic of the vector engine, ready) is such a path, and no make target times it whole |
| Whole weights-only top before placement | `make synth-ivm_top_weights PRESET=LAYOUT` gives 477,255 cells and 58 failing endpoints. 55 of them (worst -9,987.5 ps), the engine clock gate enables and the tag queue of the write-out, fail through the 8,825 loads of the core reset synchronizer output, which stay on one unbuffered net until placement buffers it, and the whole top was not placed. The other 3 are the top bits of the ring entry address of `ivm_axi_master_fetch` (worst -52.7 ps, from -155 ps before the change in the synthesis section), because synthesis shares the two adders again behind the select of `m_axi_rvalid`. Closing it needs the read handshake registered before the address update. `ivm_axi_master` alone meets with 520.7 ps |
| Four-state gate-level test | `make gls-test GLS_SIM=icarus` runs `zero_noise` on the weights-only netlist in Icarus from X and fails at 1,923.5 ns with `m_axi_awvalid` unknown. The mapped next-state logic of reset flops does not mask the unreset data of the queues behind them, so 239 reset flops take X in the first cycle after release, although the RTL holds them whatever the data (Ivinghoe-MIMO Formal Verification, section 5). The gate-level test therefore runs on two-state Verilator |
| Gate-level checks of the inline build | the inline build has no top-level test on its netlist, only the reset check from X. `make synth-ivm_top PRESET=LAYOUT` (851,844 cells) reports 5 failing endpoints before placement (worst -12,969.2 ps), the engine clock gate enables, all on the unbuffered net of the core reset synchronizer, and the whole top was not placed |
| Saturation of the basis and the projection | no register counts a saturated operation of `ivm_orth` or `ivm_proj`, because `CNT_SOLVE_SAT` counts the solve alone. The tests show the absence of saturation there through the model, which matches every written word |
| Solve lanes outside the stated class | the backward partial sums are bounded only for `cond(An')` below 1023, and the backward rows only while `d_min [An'^-1]_kk` stays below 16 (Numerics Specification, section 7.3). A near-singular group without regularization saturates 4 operations (`test_top_solve.py` case `saturation_counter`), which `CNT_SOLVE_SAT` counts |
| Uplink SINR with one weak direction | the 0.3 dB target lies in the tail of channels with one weak direction at condition number 29. With 8 nulls one of the 24 points of `make accuracy` (20 dB downlink SNR, seed 3) misses float64 by 0.344 dB, so the bucket `cond29weak-spread0-null8` is a strict xfail, and the other 23 points stay within 0.24 dB. A model-only run over 3,000 further seeds, which is not a make target, put about 0.5% of these groups above 0.3 dB (worst 0.331 dB) with each neighbor row normalized on its own, and the same share with one exponent shared by the neighbor rows, so the fixed seeds of the sweep happen to hold one such group. Without nulls the bucket reaches 0.281 dB, and the same run found 1 of 400 further groups at 0.304 dB. The rounding of the substitutions is the largest term (`dv/tests/engine/test_error_terms.py`) |
| Uplink SINR outside the stated class | 0.52 to 1.73 dB at condition numbers 20 and 29 combined with a 20 dB layer power spread, reported by `make accuracy` and not asserted |
| Column clock enable duty at the layout preset | 13.3% and 13.5%, because two columns need two passes at 4 layers. The products alone fill 12.26% of the window, so gating cannot reach 12% with two columns. With both streams at the full-band rate at once the full preset reaches 13.6%, which is measured and not checked, because the full-band rate is read as one stream at a time |
| Inline build after a pause of 65 to 127 slots | the far slot lies outside the slot record window, so its bank is released once complete and its first symbol is late with zero output (Interface Specification, section 5.3). `dv/tests/top/test_top_pause.py` case `pause_65` asserts this behaviour |
| Held-slot rejection in the weights-only build | because a distance of 128 reads as older, the rule of the Interface Specification, section 4.1, for a slot still held by a bank while not open cannot be reached in this build, and no weights-only test covers it |
| Formal proof | the two queue-order checks of the intake and the bound of each gain sum run in simulation only, and the 24-bit carry of the sums is a bounded run of 8 steps. The sequencer proof assumes that the apply loader asks for one symbol at a time (Ivinghoe-MIMO Formal Verification, section 2) |
| Coverage | Verilator 5.052 never counts the branch of an if statement in a function that ends in return, so nine clamp lines of `ivm_chol`, `ivm_gram`, `ivm_solve_post` and `ivm_vec_lane` read 0 whatever the stimulus. They are excluded in `dv/coverage/exclusions.txt` with the test that runs each, and the weight clamp at -2048 is run by no test. Five lines of `ivm_apply_buffer`, `ivm_apply_front` and `ivm_weight_engine` and the Gram wait cover point cannot be reached by any input and are excluded with the argument. The plain statements of `always_comb` blocks are not counted, because Verilator counts them only at the first evaluation |
| Surviving mutant rows | rows 100, 106, 108, 135, 149, 151 and 152 survive and are not proved equivalent, so `make mutants` fails (Mutation Table, section 6). Rows 100 and 149 change only the issue timing of the solve, which the vector engine's hazard check absorbs and no requirement bounds. Rows 106, 108 and 152 change reset values that are loaded before any read, which an induction proof cannot show. Row 151 loads the same fields one beat later, and row 135 needs more layers than descriptor acceptance allows. Rows 4 and 8 are waived. The proofs of rows 97, 112 and 147 take 12 to 15 minutes each, so only the CI set runs in CI |

## Tools

Tests use cocotb 2.1 with cocotbext-axi on Verilator, with NumPy and SciPy
for the float64 reference.
