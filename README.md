# Ivinghoe-MIMO

Ivinghoe-MIMO is a coordinated-beamforming precoder and detector for a TDD
massive-MIMO radio, written in SystemVerilog. For every group of four resource
blocks it orthonormalizes the channels of up to 8 protected neighbor-cell
users, projects them out of the own-cell channels, and forms regularized
zero-forcing downlink weights and MMSE uplink weights for up to 16 own-cell
layers on 64 antennas, through a Gram matrix and a Cholesky factorization in
fixed point with a block exponent per group. Both weight sets therefore place
nulls toward the protected users.

Two builds are made from the same units. The inline build (`ivm_top`) applies
the weights to the layer and antenna sample streams with a 384-MAC array.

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
| `make synth`, `make synth-<unit>` | OpenROAD flow synthesis and slow-corner timing (outside CI, needs `FLOW_HOME`) |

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
| Downlink EVM against float64, condition numbers 3 to 29, 0 to 30 dB | -41.5 dB worst | at most -40 dB | `make accuracy` |
| Uplink SINR against float64 at 20 dB SNR, spreads up to 20 dB | within 0.054 dB, except 0.316 dB at condition number 29 with one weak direction | within 0.3 dB | `make accuracy` |
| Apply array, cycles per subcarrier at 16, 12, 6 layers | 3, 2, 1 | 3 at 16 layers | `dv/tests/apply/test_apply.py` |
| Column clock enable duty, 4 layers, quarter of groups, full preset | 7.0% downlink, 7.4% uplink, 7.3% in TDD | at most 12% | `dv/tests/top_power/test_top_power.py` (`column_duty`) |
| Column clock enable duty, same load, layout preset | 12.9% downlink, 13.2% uplink | at most 12% | `dv/tests/top_power/test_power_layout.py` (known issue) |
| Full slot run: margin of the reused bank before its first symbol | 16,837 cycles, no late slot, every subcarrier once and in order | complete before the first symbol | `make test-full-slot` |

The accuracy sweep ran without nulls on the weight engine (132 groups). With 8
nulls, the sweep was run only outside the repository before the numerics and
nulling paths were merged. The null-depth tests also assert the accuracy
targets on their own groups.

Synthesis at the slow corner (2,713 ps) was run unit by unit with
`make synth-<unit>`.

| Unit | Preset | Cells | Worst setup slack |
|---|---|---|---|
| `ivm_axi_master` | full | 32,843 | 767.6 ps |
| `ivm_axi_master` | layout | 31,938 | 780.2 ps |
| `ivm_power_mgr` | full | 3,123 | 516 ps |
| `ivm_solve` | layout | not recorded | 191.8 ps |
| `ivm_apply_front` | layout | not recorded | 824.0 ps |
| `ivm_apply_array` (before the watchdog change) | layout | 388,780 | 11.35 ps |
@ENGINE_SYNTH@

## Known Issues

The items below are open. Each is listed with its reason.

| Item | Reason |
|---|---|
@KNOWN@

## Tools

Tests use cocotb 2.1 with cocotbext-axi on Verilator, with NumPy and SciPy
for the float64 reference.
