..
   ===========================================================================
   design_review.rst
   Review findings on the architecture and their fixes
   ===========================================================================

##################################
Ivinghoe-MIMO Design Review Record
##################################

1. Scope
========

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan against the
requirements found further cases, which are recorded in section 3. Each row
names the fix and the test or run that covers it. Test files are in
``dv/tests``. A row whose run has not been made says so.

Severity is high for data corruption, a hang or a lost slot, medium for a
degraded but recoverable outcome, and low for an ambiguity that lets two
correct implementations disagree.

2. First Review
===============

The findings of the first review are listed below.

.. list-table:: First review findings
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - DDDSU frame. The downlink of slot 5 reaches the array before the last
       uplink symbols of slot 4. With one active bank the swap happens at that
       downlink symbol, and the late uplink symbols of slot 4 leave as zeros.
     - high
     - Each stream keeps its own bank pointer and swaps at its own first
       symbol of a new slot. A bank is rewritten only when neither stream can
       still use it.
     - Top level: ``test_top_slots.py`` case ``dddsu_frame`` (both presets).
       Unit: ``test_job_seq.py`` cases ``dddsu_frame`` and
       ``overlapping_streams``.
   * - 2
     - Slot n+1 is late. Its swap never happens, and a rule that holds slot
       n+2 back until the swap to n+1 blocks every later slot.
     - high
     - A late decision abandons the late slot, clears its bank and hands it to
       the next queued slot at once.
     - Top level: ``test_top_slots.py`` case ``late_slot_then_on_time``.
       Unit: ``test_job_seq.py`` case ``late_slot_then_on_time``.
   * - 3
     - A slot with no symbols never triggers a swap, so the next slot is
       declared late, and the weights-only build stops after two slots.
     - high
     - The end-of-slot descriptor declares the symbol counts of each
       direction, and a bank is freed when each direction has passed its count
       or begun a later slot.
     - Top level: ``test_top_slots.py`` case ``slot_without_symbols``.
       Weights-only build: ``test_top_weights.py`` case ``many_slots`` (six
       slots, none with symbols). In that build a bank is freed when the
       last write response of its slot returns.
   * - 4
     - The last group of a slot waits for group 0 of the next slot before its
       solve runs, so the engine deadlocks at the end of every slot.
     - high
     - The engine drains whenever the next group cannot start, so solve(g)
       runs alone once its factorization is done.
     - Top level: ``test_top_slots.py`` case ``slot_end_without_next``.
       ``test_weight_engine.py`` drains after the last group of every case
       list, under the drain assertion of ``ivm_weight_engine``.
       Every ``test_top_null.py`` case ends its slot with no further
       estimates queued.
   * - 5
     - With 1.5 symbols each of downlink lead and uplink lag, about 144,800
       cycles remain for a slot's weights, less than 68 x 2,400.
     - medium
     - The tolerated lead plus lag is specified, and the engine aims at about
       1,800 cycles per group.
     - Throughput and slot completion with 8 nulls are measured by
       ``test_top_null_rate.py`` in ``make test`` (2,117 cycles per group,
       slot complete 11,315 cycles after the last estimate). The tolerance
       is derived in
       Interface Specification section 7.7. ``make test-full-slot`` runs
       three slots of 68 groups with 16 layers and 8 nulls at the stated lead
       and lag, with no late slot and every subcarrier leaving once and in
       order.
   * - 6
     - A downlink symbol that loses its tail never gets ``tlast``, and
       whole-symbol arbitration holds the uplink for many symbols.
     - medium
     - A programmable symbol watchdog completes the open symbol with zeros,
       releases the array and logs a length error.
     - Top level: ``test_top_apply.py`` case ``truncated_downlink``. Unit:
       the watchdog cases and case ``symbol_faults`` of ``test_apply.py``.
   * - 7
     - A bad range on the end-of-slot descriptor is rejected, the slot never
       closes and a whole slot of good weights is discarded as late.
     - medium
     - A rejected end-of-slot descriptor still closes its slot, and an accepted
       descriptor for a later slot closes any open slot.
     - Top level: ``test_top_slots.py`` case ``descriptor_rules``. Unit:
       ``test_job_seq.py`` case ``rejections``.
   * - 8
     - The layout preset carries about 190 real multipliers and exceeds what
       the flow can route on a 24 GB machine in one piece.
     - high
     - ``make pnr`` lays out unit by unit, and a unit still over 40,000 cells
       as its repeated slice, with cell counts checked before routing.
     - ``make pnr`` laid out the 20 pieces marked in ``syn/pnr_pieces.csv``
       at the layout preset to the end, with every net routed, no router DRC
       violation and no negative setup or hold slack at either corner. The
       three pieces not laid out after two or more attempts each are listed
       among the known issues of the README, and ``make pnr-report`` gives the reason for every piece
       without a layout. Per-unit synthesis at the layout preset is run by
       ``make synth-<unit>``.

3. Second Reading
=================

The cases below were found by a second reading of the plan. Each held for
the plan as written.

.. list-table:: Second reading findings
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 9
     - Bank A serves slot n and slot n+1 is late, so A stays in force. Bank B
       is handed to n+2 and completes well before n+1 ends. Both streams have
       begun a slot later than n, so A counts as free, and a queued n+3 is
       written into A while symbols of n+1 still read it.
     - high
     - A bank that serves a late slot is held until both streams have
       finished that slot (Interface Specification, section 5.3).
     - Unit: ``test_job_seq.py`` cases ``late_slot_holds_fallback`` and
       ``late_slot_bookkeeping``. An assertion in
       ``ivm_job_seq`` checks that a released bank is named by no stream.
   * - 10
     - Groups 30 and 31 arrive merged. With order checks that compare only
       against the expected group, every later group is either muted forever
       or the rest of the slot is lost.
     - high
     - The ingest compares the arriving slot and group with the expected one,
       mutes skipped groups and keeps the arrival, and drains an earlier
       arrival without advancing the job (section 5.4).
     - Unit: ``test_ingest.py`` case
       ``lost_groups_mute_only_themselves``. Top level:
       ``test_top_ingest.py`` case ``lost_tlast``.
   * - 11
     - After a downlink-only slot the uplink pointer still names the bank of
       an older slot. If the next slot is late, the uplink keeps that bank,
       which has already been cleared and rewritten.
     - high
     - Both streams of a late slot are served from the bank of the latest
       complete slot that either stream has started (section 5.2).
     - Unit: ``test_job_seq.py`` case
       ``fallback_after_downlink_only_slot``.
   * - 12
     - While downlink lead and uplink lag overlap at 16 layers, both streams
       need more array time than a symbol period, and whole-symbol
       arbitration of paced streams starves one of them, so the stated
       four-symbol tolerance fails.
     - high
     - Arbitration and buffering of the apply array, and the tolerance derived
       from the array load (section 7).
     - Derivation in Interface Specification section 7.7.
       ``test_apply.py`` case ``overlap_16`` and ``test_top_apply.py``
       case ``lead_and_lag`` run both streams together.
   * - 13
     - A core reset clears the core half of the register bridge while a
       request it accepted is still unanswered, so the bus master waits for a
       response forever.
     - high
     - The bus half answers every accepted but unanswered request with SLVERR
       when it sees the core reset, and discards a later core response
       (section 6).
     - ``test_regs.py`` cases ``core_reset_in_flight``,
       ``core_reset_half_write`` and ``reset_stress``. Top level:
       ``test_top_regs.py`` case ``core_reset_with_accesses_outstanding``.
   * - 14
     - The SINR estimate S / (P - S) takes P from the output power, which is
       dominated by the random power of QAM data, so at 30 dB the estimate is
       wrong by an order of magnitude.
     - medium
     - The estimate is the MMSE SINR from the gains mu and 1 - mu that the
       weight engine computes, summed over the groups of the serving bank
       (section 7.5).
     - ``test_engine.py`` checks the SINR field of ``m_layer_tuser`` bit for
       bit against the model, and ``test_apply.py`` and
       ``test_apply_sinr.py`` (case ``estimates_at_done``, every lane code of
       the estimate unit) check the log-domain arithmetic.

4. RTL Reading
==============

The RTL was read against the specification once the units were in place.
The faults it found are listed below, each confirmed by a scratch
simulation or by timing, and each fixed at its cause.

.. list-table:: RTL reading findings
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 15
     - The uplink plays slot 0 and the downlink then runs 128 downlink-only
       slots. By serial comparison slot 0 now looks later than the new slots,
       so every descriptor is rejected and every slot is late, with no
       recovery until the uplink plays again. A gap of 140 slots in the
       descriptors has the same effect.
     - high
     - Every slot record is kept only within 63 slots before to 64 slots
       after the newest slot begun on either stream (Interface
       Specification, section 5.2).
     - ``test_job_seq.py`` cases ``idle_uplink_ages_out``,
       ``descriptor_gap_ages_out`` and ``record_window``.
   * - 16
     - Two slots are abandoned in a row. Estimates of the first are then
       logged as out of order, or stall ``s_chan`` while no group is
       expected.
     - medium
     - The ingest remembers the last four abandoned slots and ages them by
       the same window (section 5.4).
     - ``test_ingest.py`` cases ``abandoned_slots_drain``,
       ``abandoned_slots_capacity`` and ``abandoned_slot_ages_out``.
   * - 17
     - At the full preset the Cholesky factor RAM is a macro without an
       output register, and its read data reached a multiplier through
       three multiplexers in one cycle.
     - medium
     - The RAM data and the selected operand are registered before the
       products.
     - ``make synth-ivm_solve`` at the full preset, and the bit-exact
       ``test_chol.py`` unchanged.
   * - 18
     - A descriptor with a nonzero ``null_mask`` produced weights without
       nulls and no error, because the orthonormalizer and projection are not
       built.
     - high
     - Such a descriptor was rejected until nulling was built. The
       orthonormalizer and projection now form the nulls (Numerics
       Specification, sections 13 and 14), and the rejection is removed.
     - ``test_top_null.py``, every case with nulls (descriptor accepted,
       weights bit-exact, null depth), and ``test_job_seq.py`` case
       ``rejections``.
   * - 19
     - Both streams skip slot 5 and begin slot 6 while the bank of slot 5 is
       still being written. The bank is held until it completes and is then
       released unused, so the bank for the next queued slot comes late.
     - medium
     - A bank still being written for a slot that both streams have passed
       is abandoned like the bank of a late slot, without an error
       (Interface Specification, section 5.3).
     - Top level: ``test_top_apply.py`` case ``skipped_slot_abandoned``.
       Unit: ``test_job_seq.py`` case ``skipped_slot_abandoned``. Assertions
       in ``ivm_job_seq`` and ``ivm_job_seq_bank`` run in every sequencer
       test.
   * - 20
     - The uplink finishes slots 6 and 7 on declared downlink counts of zero,
       and a stray downlink symbol of slot 6 then arrives. Only slot 7 was
       remembered, so slot 6 was declared late and served from the fallback
       bank, although its uplink used its own bank.
     - high
     - Each stream remembers the latest slot that it finished on a count of
       zero, and a symbol of that slot or an older one that no complete bank
       holds leaves as zeros with ``SYMBOL_COUNT`` (section 5.2).
     - Unit: ``test_job_seq.py`` case ``zero_count_older_slot``.
   * - 21
     - ``make synth-ivm_apply_array`` at the layout preset missed the clock by
       5.5 ps on a path from the ``WATCHDOG`` compare to ``s_ant_tready``.
     - medium
     - The expiry is decided a cycle ahead and registered, with the limit of
       the cycle before (section 7.4).
     - ``make synth-ivm_apply_array PRESET=LAYOUT``, and ``test_apply.py``
       cases ``watchdog_boundary``, ``watchdog_truncated`` and
       ``watchdog_backpressure``.

5. Weights-Only Build Review
============================

The specification of the weights-only build (Interface Specification,
section 8) was reviewed in the same way. Its findings are listed below. The
top-level tests of the build are in ``dv/tests/top_weights``. A scratch run
named here is not part of the committed test suite.

.. list-table:: Weights-only build findings
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Eight bursts are outstanding and all 16 beats of the next burst have
       been sent while its address waits. A write error then stops further
       writes of the slot, the address is never issued, and the slave pairs
       the orphan beats with the next address it accepts.
     - high
     - The address of a burst is queued in the cycle in which its first beat
       is read from the bank and is always issued. The group record in
       progress at an error is finished (sections 8.1 and 8.6). The RTL
       already behaved this way and the text was corrected.
     - ``test_weights_errors.py`` case ``error_with_data_ahead`` at the
       full preset. Responses are held and the address channel stops after
       six bursts of a group, so eight bursts are outstanding and the next
       two have sent all 16 beats while their addresses wait. The first
       burst is then answered SLVERR. Every queued address is issued with its own beats, the group
       is finished in its nine bursts, no later group of the slot is started
       and the next slot is written whole.
   * - 2
     - A descriptor read fails. ``rready`` is held low until the failure
       status record has been answered, but that record is a write issued
       after the read, and a slave that serves in arrival order never
       answers it.
     - high
     - Every beat of a read burst is taken, because queue room was reserved
       when the burst was issued. Only the next read address waits for the
       failure records (section 8.6). Each failed entry of a burst gets its
       own record, and read errors are logged on their own error event.
     - ``test_weights_errors.py`` case ``read_burst_errors`` (SLVERR and
       DECERR beats in one burst of four entries).
   * - 3
     - ``RING_SIZE`` 64, ``RING_CONS`` 0, ``RING_PROD`` 1. A read burst of
       four entries pushes the stale entries 1 to 3.
     - high
     - A read burst also stops at ``RING_PROD`` (section 8.3). The RTL
       already bounded the burst and the text was corrected.
     - ``test_weights_corners.py`` case ``ring_stops_at_prod`` checks the
       read bursts on ``m_axi`` with stale descriptors in entries 1 to 3.
       The first burst reads entry 0 alone and no entry from ``RING_PROD``
       on is read. Once ``RING_PROD`` is 3, the next burst reads entries 1
       and 2.
   * - 4
     - A status record write fails. Its entry keeps the cleared area, which
       reads as a valid record of slot 0. The error log records slot 0 and
       group 0, the same as a failed descriptor read or a group record of
       slot 0.
     - medium
     - Word 0 of a status record carries a phase bit that starts at 1 and
       inverts at each pass over the status area (section 8.5). A failed
       status record logs group 127 and a failed descriptor read group 126
       (section 8.6).
     - ``test_weights_errors.py`` case ``decerr`` (fetch, group write and
       status record write) and ``test_top_weights.py`` case
       ``axi_errors``.
   * - 5
     - Writes were issued with ``AWCACHE`` 3 (bufferable), so an interconnect
       can answer a write from a buffer before the data is visible, and the
       status record can be seen before the group records.
     - medium
     - Every write is issued with ``AWCACHE`` 2, normal non-cacheable and
       non-bufferable (sections 8.1 and 8.8).
     - The ``m_axi`` checker of ``dv/tests/top_weights/weights_bench.py``
       checks ``AWCACHE`` 2 and ``ARCACHE`` 3 on every burst of the tests
       built on it, among them ``test_top_weights.py`` and
       ``test_weights_errors.py``.
   * - 6
     - A descriptor in the middle of a slot is rejected or lost, and the
       slot still gets an ok record. A slot whose descriptors are all
       rejected gets no record. A lost ``end_of_slot`` entry leaves the slot
       open until a later slot is accepted.
     - medium
     - Slot records carry the ring indices of the slot's first and last
       accepted descriptor, the count of its rejected descriptors with
       ``status`` 3 when it is nonzero, and the count of other rejections
       since the previous record. A slot with no bank and a lost
       ``end_of_slot`` entry are specified (section 8.5).
     - ``test_weights_errors.py`` case ``ring_rejects`` (every rejection
       rule of section 4.1) and ``test_top_weights.py`` case
       ``rejected_in_ring``.
   * - 7
     - A record of 132 beats split at 4 KB takes up to 12 bursts, so with 8
       outstanding the ninth waits for the first response. The stated
       budget ignored this.
     - low
     - The budget is restated per burst. The write-out of consecutive groups
       overlaps, and 8 outstanding bursts keep the engine rate for write
       latencies up to 600 cycles (section 8.9). The depth is unchanged.
     - ``test_weights_rate.py`` case ``throughput_unaligned`` (``make
       test``) runs 20 groups with 8 nulls at the full preset, in records
       five lines past a 1 KB boundary, at a write latency of 550 to 650
       cycles. It measured 2,039 cycles per group against the target of
       2,400, with 8 bursts outstanding at the peak. An earlier scratch run
       without nulls and with records aligned to 1 KB gave 1,065 cycles per
       group. ``test_top_weights.py`` case ``record_split`` checks every
       burst of three unaligned records against the split rule (finding 14).
   * - 8
     - The interconnect is not reset with ``rst_n``. A core reset in the
       middle of a burst leaves the slave waiting for beats or responses
       that never come.
     - medium
     - ``AXI_CTRL.STOP`` finishes every burst already started and the
       record in progress, then starts nothing new. ``AXI_STATUS[7]`` shows
       that the port is quiet. The reset sequence is stop, wait for quiet,
       then reset (section 8.7).
     - ``test_weights_errors.py`` cases ``stop_then_reset`` (memory keeps
       its contents and the ring is resumed) and ``stop_doorbell``.
   * - 9
     - The last channel estimate of a slot never arrives. With no symbols
       there is no late rule, so the bank is held indefinitely.
     - medium
     - No hardware change. The limitation is stated, with the ways out: a
       later group, which mutes the missing ones, or the stop and reset
       sequence (sections 8.6 and 8.7).
     - ``test_weights_corners.py`` case ``ring_queue_room`` holds both banks
       with slots whose estimates are withheld and releases them when the
       estimates arrive. The stop and reset sequence is run by
       ``test_weights_errors.py`` case ``stop_then_reset``.
   * - 10
     - The slot record window moves only when a stream begins a slot, which
       never happens in this build. After a pause of 128 or more slots a new
       descriptor looks older than the last accepted one and every
       descriptor is rejected.
     - high
     - The last accepted slot is forgotten when its status record has been
       answered and no later descriptor has been accepted (section 8.6). The
       first task accepted without a previous slot to compare with is an
       order start, at which the ingest restarts its order checks, because
       the task-order assertion of ``ivm_chan_ingest`` fired on the first
       such task after a jump of 128 slots (section 5.4).
     - ``test_weights_pause.py`` cases ``pause_63``, ``pause_64``,
       ``pause_65``, ``pause_128``, ``pause_300`` and
       ``reopen_forgotten``.
   * - 11
     - The text left open the end of the 32-descriptor hold, the rest of a
       failed group, bank release by fetch-failure records, the order of
       two status records ready together, the status entry after ``n``
       wraps, partial-strobe size writes, the status record in the
       outstanding count, the meaning of ``AXI_STATUS[5]`` and
       ``GROUP_ACTIVE``.
     - low
     - Each is now stated in sections 8.1 to 8.6, as the RTL behaves.
     - ``test_weights_corners.py`` cases ``held_until_started`` (with every
       response held, fetching pauses at ``RING_CONS`` 40, so a descriptor
       is released once the write-out of its last group has started),
       ``status_ready_together`` (a slot record goes ahead of an earlier
       fetch failure that waits behind the same outstanding record),
       ``fetch_failure_keeps_banks``, ``size_write_strobes``,
       ``slot_busy_bit`` (``AXI_STATUS[5]`` and ``[6]``) and
       ``group_active_ignored`` (``GROUP_ACTIVE`` and ``WATCHDOG``). The
       rest of a failed group is run by ``test_weights_errors.py`` case
       ``error_with_data_ahead``. The status entry after ``n`` wraps needs
       2^32 records and is not simulated. No case holds eight bursts with a
       status record among them, although the ``m_axi`` checker counts
       status records among the eight in every test.
   * - 12
     - The master told an accepted descriptor from a rejected one by the fall
       of the queue level and a reject pulse in the same cycle, so its
       entries rested on the timing of two status signals and not on an
       answer for each descriptor.
     - medium
     - The sequencer answers every descriptor that it takes with one
       response, in push order, carrying the outcome and the reason
       (section 10). The master marks its entries from it.
     - ``test_job_seq.py`` compares every response with the model, and
       ``test_top_weights.py`` case ``rejected_in_ring``. Mutant rows 73 to
       77.
   * - 13
     - A group of a descriptor with ``ul_noise`` 0 has an error of exactly
       zero, but the master formed the error word of its record as
       ``2^23 - gain`` and wrote the rounding left in the gain.
     - low
     - The master keeps a zero-error flag per group and writes zero error
       words for it.
     - ``test_weights_records.py`` case ``zero_noise``.
   * - 14
     - Section 8.9 split a record at every 16th beat of the record and at
       every 4 KB boundary, so an unaligned record of 132 beats took 10 to
       12 bursts. The RTL starts a new count of 16 beats after a 4 KB split,
       so the same records take 9 or 10 bursts, and the case
       ``record_split`` failed against the text.
     - low
     - The RTL split is kept, because it gives fewer and longer bursts under
       the same two AXI4 limits and keeps every burst rule of section 8.1.
       Section 8.9 now states it, with the per-burst budget of 10 bursts.
     - ``test_top_weights.py`` case ``record_split`` compares the address
       and length of every burst of three records that start five lines
       past a 1 KB boundary.

6. Nulling, Numerics and Power Review
=====================================

The nulling steps (Numerics Specification, sections 13 and 14), the solve
with its headroom and the per-layer uplink exponent (sections 7, 9 and 10),
the SINR estimate and power management (Interface Specification, sections
7.5 and 7.10) were reviewed in the same way, from the two specifications
only. The findings and their state are listed below. A finding without a fix
is listed among the known issues of the README.

.. list-table:: Nulling, numerics and power findings
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - One own row at full scale on every antenna and one neighbor row
       against it. A projected lane reaches 72,087 and the prescale by two
       of section 7 saturates it at 18 bits, giving about -21 dB of weight
       error with no flag.
     - high
     - A prescale by ``2^pre`` chosen per set from the largest diagonal
       entry (Numerics Specification, section 7.1), and the guard and row
       shift of the projection (section 14), which keep the projected row
       inside 18 bits.
     - ``test_saturation_cases.py`` case ``prescale`` and
       ``test_top_solve.py`` case ``saturation_channels``, both at the
       accuracy targets with no saturated solve operation. Mutant rows 78
       and 79.
   * - 2
     - Two own rows without nulls, ``cond(H)`` about 7.2, one row at full
       scale on every antenna. A forward partial sum reaches 144,175 and
       saturates.
     - high
     - The prescale of row 1, with the forward rows kept at ``Y 2^16``.
     - ``test_saturation_cases.py`` case ``forward`` and
       ``test_top_solve.py`` case ``saturation_channels``.
   * - 3
     - Two own rows without nulls, ``cond(H)`` about 25.6, at 20 dB. A
       backward partial sum reaches -195,174 and saturates, because a factor
       of 8 of headroom covers ``cond(H)`` up to about 8 only.
     - high
     - A 4-bit headroom shift before the backward pass bounds the backward
       sums for ``cond(An')`` below 1023 (Numerics Specification, section
       7.3), and ``CNT_SOLVE_SAT`` counts every saturated solve operation.
       Outside that bound a lane can still saturate, which is a known issue.
     - ``test_saturation_cases.py`` case ``backward``, and
       ``test_top_solve.py`` case ``saturation_counter``, which reads a
       nonzero count on a near-singular group.
   * - 4
     - Section 7 lets the two weight sets interleave. An uplink power request
       between two downlink ``VOP_POWER`` requests would restart the shared
       accumulators and corrupt ``pmax`` of the downlink.
     - high
     - The downlink sweep runs from its ``first`` to its ``last`` request
       with no other ``VOP_POWER`` request between them (Numerics
       Specification, section 7.2).
     - ``test_weight_engine.py``, ``test_accuracy.py``, ``test_top_null.py``
       (bit-exact against the in-order model on every group they run, at up
       to 16 layers).
   * - 5
     - Full-scale line-of-sight rows. A projected lane can reach
       ``(|h_l| + ||h||) / 2``, above the 18-bit range, so the projection
       itself saturates and the null fills to about -23 dB.
     - medium
     - Before the fix the RTL gave -5.0, -6.0 and -16.9 dB null depth on
       such rows. The own rows are scaled by a guard ``2^-g`` before the
       removals and by a row shift after them, and the group exponent takes
       both (Numerics Specification, section 14).
     - ``test_top_null.py`` case ``line_of_sight`` on both presets. Mutant
       rows 82 and 83.
   * - 6
     - Two descriptors of a slot with different ``own_mask``. ``gain_sum[k]``
       is indexed by active layer, so a lane's SINR blends two users.
     - medium
     - The sums are indexed by stream lane, and a lane on which two
       descriptors of a slot put different users reports ``0x80``
       (Interface Specification, section 7.5).
     - ``test_top_apply.py`` case ``sinr_two_descriptors``. Mutant rows 69
       to 71.
   * - 7
     - ``ul_noise`` of 0 gives ``error = 0`` and the lane reports ``0x80``,
       the code of a lane without a layer.
     - low
     - The engine writes an error of zero for ``ul_noise`` 0 and the lane
       reports +127 (Interface Specification, section 7.5).
     - ``test_top_apply.py`` case ``sinr_zero_noise``, and
       ``test_weights_records.py`` case ``zero_noise`` for the records of
       the weights-only build. Mutant row 72.
   * - 8
     - ``PM_WINDOW`` saturates after 2^32 cycles while the column counters go
       on, so a long window reads a duty of 12% or 18% instead of 7%.
     - medium
     - Every power counter holds once ``PM_WINDOW`` is full, until
       ``PM_CLEAR`` (Interface Specification, section 7.10.3).
     - ``test_power_counters.py`` with 8-bit counters, and the assertion of
       ``ivm_power_mgr``. Mutant row 68.
   * - 9
     - The select rule of section 7.10.2 read literally gates weight writes
       by the scheduled map, which is set only by the side write that
       follows the words, so every write would be dropped.
     - medium
     - The RTL selects the macro for every weight word that the engine
       writes, and the text now states the write rule that way (Interface
       Specification, section 7.10.2).
     - ``test_top_power.py`` case ``weight_store_selects`` and the bit-exact
       top-level tests.
   * - 10
     - ``FORCE_ON`` clocks a column outside its activity. A register whose
       only enable is the gate would copy a half-loaded shadow copy.
     - low
     - The text states that every weight, product and sum register of a
       column holds its value when clocked outside its activity (Interface
       Specification, section 7.10). The input registers of a column are the
       exception. They follow their ports in every clocked cycle and are read
       only under their registered valid flags.
     - ``test_top_power.py`` case ``force_on_traffic``: ``FORCE_ON`` set
       and cleared in mid-traffic, outputs bit-identical to the model.
   * - 11
     - The Cholesky gate does not list the intake of a Gram entry. A buffer
       behind that gate would lose entries that arrive while it is idle.
     - low
     - The solve gate covers the Gram intake and is open whenever the
       Cholesky gate is (Interface Specification, section 10).
     - ``test_chol.py`` drops the Cholesky enable at random while it is
       idle.
   * - 12
     - Neighbor rows 48 dB under the own rows share the group exponent, so
       their mantissas keep a few bits and the null depth falls to -30.1 dB,
       and to about -24 dB at 60 dB under.
     - medium
     - The neighbor rows are normalized as a block of their own at ingest
       (Interface Specification, section 5.6), because the basis does not
       depend on their scale.
     - ``test_top_null.py`` case ``extreme_exponents`` on both presets.
       Mutant rows 80 and 81.

7. Verification Closure Findings
================================

The top-level tests of slot jumps and of the neighbor basis and the induction
proofs of the job sequencer found the cases below. Each was worked through
against the Interface Specification before the design or the text was changed.

.. list-table:: Verification closure findings
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The symbol streams of the inline build pause for 128 slots or more.
       Every later slot number then reads as older than the stream's
       current slot, so every symbol leaves as zeros until the numbers come
       back within 127 slots.
     - high
     - A symbol whose slot is 64 to 128 slots older than its stream's
       current slot lies outside the slot record window and begins a new
       slot, which becomes the newest slot (section 5.2).
     - ``test_top_pause.py`` cases ``pause_128``, ``pause_150`` and
       ``pause_300``.
   * - 2
     - Two slots exactly 128 apart are neither later nor older under the
       serial comparison, and no rule of sections 4.1 and 5.2 named that
       distance. The model and the RTL disagreed on it.
     - low
     - A slot is later only at a distance of 1 to 127, and every other
       nonzero distance reads as older (section 5.2).
     - ``test_weights_errors.py`` case ``distance_128`` and
       ``test_top_pause.py`` case ``pause_128``.
   * - 3
     - A late slot is remembered for the stream that has not reached it.
       The other stream then jumps back by 64 slots, so it stands before the
       late slot again while the fallback bank has already been released.
     - medium
     - A remembered late slot that is later than a newest slot set back by
       such a jump is dropped with the other stream's record, and a stream
       that reaches it declares it late anew (section 5.2).
     - ``test_job_seq.py`` case ``far_jump_before_late_slot``, which failed
       on the earlier RTL, and the ``prove_late`` induction of
       ``make formal``.
   * - 4
     - Two symbol decisions in consecutive cycles can leave a stream record
       ahead of the newest slot, because the drop uses the newest slot of
       the cycle before.
     - low
     - No change. The apply loader asks for one symbol at a time and waits
       for the answer, so decisions are at least three cycles apart. The
       formal environment states that rule (Ivinghoe-MIMO Formal Verification,
       section 2).
     - ``make formal``, tasks ``prove_inline`` and ``prove_late``.
   * - 5
     - One flat full-scale neighbor row beside seven rows of 0 and 1 about
       90 dB below it. The shared neighbor exponent leaves the weak rows at
       0 and 1, the rank test keeps them because it compares each row with
       its own power, and their first-pass removals round to nothing. The
       basis error reaches 3.8e-4 against the bound of 2.4e-4.
     - medium
     - Each neighbor row is normalized with its own shift at ingest
       (Interface Specification, section 5.6). The own rows keep their
       common group exponent.
     - ``test_top_null.py`` case ``weak_neighbor_rows`` on both presets.

8. Solve Prescale and Reset Release Review
==========================================

The row prescale of the solve (Numerics Specification, section 7) and the
reset tree that drives only reset pins (Interface Specification, section 6)
were reviewed before they were merged, by a reviewer who had the requirements
and the changed specifications only. The reviewer worked the cases with the
transaction model and read no RTL. The findings are listed below.

.. list-table:: Solve prescale and reset release findings
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - 64 antennas, 16 layers, 8 nulls. Own row 0 holds -32,767 on antenna 0
       and 4,600 elsewhere, row 1 holds 4,600 on every antenna. Row 1 takes
       a gain of 2 and its antenna 0 partial sum reaches 144,923, so the
       forward pass is repeated. With gains on both sets this cost 304
       requests per group, and a flat line-of-sight pair repeats in every
       group of a slot.
     - high
     - Gains and the repeat are limited to the uplink set, and a pass with
       no gain is never repeated. The cost of a repeated group is stated
       (Numerics Specification, section 7.5). Such a slot still takes about
       2,329 cycles per group, above the one-symbol tolerance of the
       Interface Specification, section 7.7, which is a known issue.
     - ``test_solve_schedule.py`` case ``solve_schedule`` (repeated groups
       of this channel at both presets) and ``test_solve_corners.py`` case
       ``forward_repeat``.
   * - 2
     - The same group adds 1 to ``CNT_SOLVE_SAT`` although its weights never
       use a clipped lane.
     - medium
     - No RTL change. Section 7.4 of the Numerics Specification states that
       the count includes a repeated pass. A count of repeats of its own is a
       known issue.
     - ``test_solve_corners.py`` case ``forward_repeat`` checks the count
       against the model.
   * - 3
     - A collapsed layer has a row peak of 0, which gave it the largest gain.
       Two live rows without gain whose pass clips then repeat their pass
       with the same result, and the count grows.
     - low
     - A row with a peak of 0 takes no gain (Numerics Specification, section
       7.1), in the RTL and the model.
     - ``test_top_solve.py`` case ``zero_row_spikes`` on both presets. The
       zero row lies beside two spike rows whose pass clips, and
       ``CNT_SOLVE_SAT`` must equal the count of the same groups without
       that user (8 at both presets). A gain on the zero row would repeat
       the clipped pass and raise the count.
   * - 4
     - The start of the repeat was not stated. A repeat that starts at the
       first clipped response counts fewer operations and writes a row that
       an older update of the first pass still writes.
     - low
     - The clipped pass is issued to its end, and the repeat starts after
       every response of that pass has returned (section 7.2).
     - ``test_solve_corners.py`` case ``forward_repeat``.
   * - 5
     - Core reset alone with a beat offered on ``s_chan`` from the release.
       The text counted the release edge in two ways, so a beat could be
       read as accepted at the edge where the ingest is still in reset.
     - low
     - The release timing is stated once, in edges from the first sample of
       the synchronizer, for the streams and for ``m_axi`` (Interface
       Specification, section 6).
     - ``test_top_reset.py`` case ``chan_beat_at_release`` offers a beat
       outside any group on ``s_chan`` across two releases of ``rst_n``.
       The beat is not taken up to e2 and is discarded without an error.
       Section 6 gives e3 only as the earliest edge, so no exact edge is
       asserted, and the RTL takes the beat at e5. The release edge of
       ``m_axi`` cannot be reached from the ports, because the master
       issues nothing until the ring has been set up again.

9. Reciprocity Calibration Review
=================================

The plan of the reciprocity calibration (Interface Specification, sections
3.2, 4.2 and 5.7, and Numerics Specification, section 15) was reviewed before
its RTL was written, by a reviewer who had the requirements, the plan and the
landed specifications. The findings C1 to C5 are listed below with their
fixes. Findings C6 and C7 were found later, by the accuracy tail of the
transaction model and by the proof of the job sequencer.

.. list-table:: Reciprocity calibration findings
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - The float64 reference was ``diag(c) W``, while the design normalizes
       each layer after the correction. With ``c = 1.5`` on every antenna
       the reference is ``1.5 W x`` against the design's ``W x``, an EVM of
       -9.5 dB, so the accuracy test could never pass.
     - high
     - The reference multiplies antenna ``a`` by ``c_a``, then normalizes
       each layer and applies the common antenna-power factor, as the design
       does.
     - ``test_cal_accuracy.py`` (inline) and ``test_cal_records.py``
       (weights-only), case ``test_downlink_evm`` with random, unit and
       half-magnitude tables, and the calibrated slot of
       ``test_top_null_rate.py`` at 64 antennas and 16 layers.
       ``make accuracy-tail`` runs the class with random tables.
   * - C2
     - Q2.14 bounds each part, not the magnitude, so a coefficient can reach
       2.83. A coefficient above 1.0 grows every later lane of the solve, and
       ``0x7FFF + j0x7FFF`` on one antenna clips a forward lane (-29.8 dB
       EVM).
     - high
     - A coefficient above magnitude 1.0 is refused with SLVERR and logged
       as ``ERR_CAL_RANGE``. Software divides the table by its largest entry.
       Every bound of the solve holds unchanged.
     - ``test_cal_control.py`` case ``refusals`` (both limits, 1.0 accepted),
       ``test_regs_cal.py`` case ``cal_range``, and the accuracy cases with
       tables of magnitude 1.0 and 0.5 with ``test_solve_saturation``
       (``CNT_SOLVE_SAT`` reads 0).
   * - C3
     - The lane-wise product reads the own row and the calibration row and
       writes the working row, but a vector request names two rows and
       writes ``row_b``, so layer 0 would overwrite the calibration row. A
       copy and an in-place product add 16 requests per group and lose the
       11-cycle margin of the one-symbol lead plus lag at 16 layers.
     - high
     - The request gains ``row_w``, which the busy check covers, and the
       prescale stays one request per layer.
     - ``test_solve_schedule.py`` with every group calibrated (same requests
       and cycles), the calibrated groups of ``test_top_null_rate.py`` and
       ``test_weights_rate.py`` case ``throughput_nulls`` (2,117 cycles per
       group with and without calibration), and ``test_weight_engine.py``
       case ``vec_cmul_hazard``.
   * - C4
     - The commit was taken at the first group of a slot later than the one
       before it. In the weights-only build software may post every slot as
       slot 0, so the commit is never taken and every later shadow write is
       refused until reset. The first slot after a core reset and an order
       restart after a pause also miss it.
     - high
     - The commit is taken with the first job dispatched into a newly
       assigned bank.
     - ``test_cal_weights.py`` cases ``slot_reuse`` and
       ``core_reset_commit``, ``test_cal_control.py`` cases
       ``commit_order_restart`` and ``core_reset_commit``, the job sequencer
       cases ``cal_slot_reused``, ``cal_order_restart`` and
       ``cal_reset_with_commit``, and the properties ``cal_take_first`` and
       ``cal_one_binding`` of ``make formal``.
   * - C5
     - The status named the slot at which the commit was taken. If that slot
       is late it is served from the previous bank with the old table, so the
       new table goes on air a slot later than reported. After reset the
       status read 0, the same as a commit at slot 0.
     - medium
     - Each bank records an 8-bit commit count. ``CAL_STATUS`` shows the
       count of the last commit taken and the count of the bank in force on
       each stream, and the weights-only record carries its bank's count.
       Reset clears the count.
     - ``test_cal_control.py`` case ``commit_late_slot``: the stream counts
       show the old count through the late slot and the new count from the
       next slot on.
   * - C6
     - A table of magnitude 0.5 on every antenna loses one bit of every
       corrected lane. Over the 3,036 class groups of the transaction model
       the worst downlink EVM was -37.9 dB, with 31 groups over the target,
       all at condition number 29 with one weak direction.
     - medium
     - The table is held in the calibration rows at ``2^k`` times its value,
       with ``k`` the largest value up to 3 that keeps every coefficient at
       or below 1.0 (Numerics Specification, section 15). The per-layer
       normalization removes the common factor.
     - ``make accuracy-tail`` with the half-magnitude table, and
       ``test_weight_engine.py`` case ``weight_engine_cal``.
   * - C7
     - A task withdrawn by an abandon in the cycle in which the ingest took it
       kept its take in the sequencer and in the ingest, so the take reached
       the engine twice and the second copy could write a newer table into a
       calibration row still in use.
     - high
     - The take is kept only by the ingest once it has taken the task, and a
       take of a dropped task rides on the next task handed to the engine
       (Interface Specification, section 5.7).
     - The property ``cal_take_kept`` of the job sequencer proof and the
       ingest case ``dead_task_passes_marks``.

10. Pause and Renew Findings
============================

The cases below concern slots across a pause of the symbol streams, the
memory of abandoned slots in the ingest and the counts of a late slot. Each
was checked against the Interface Specification, sections 4.1, 5.2 and 5.4,
and its test fails on the RTL before the fix.

.. list-table:: Pause and renew findings
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - The slot left open before a pause of 193 to 253 slots was still the
       last accepted slot after the expiry, so the first slots after the
       pause were rejected as older and declared late.
     - high
     - An expiry forgets the last accepted slot even while it is open. A
       new slot compared with no earlier slot drops the banks that no
       stream has started, except those of the 63 slots before it
       (section 4.1).
     - ``test_top_recovery.py`` cases ``open_slot_pause_193``,
       ``open_slot_pause_253``, ``complete_slot_pause_253`` and
       ``two_slots_pause_193``. ``test_job_seq.py`` case
       ``pause_with_open_slot``.
   * - P2
     - Estimates of a slot that the ingest remembered as abandoned were
       drained when they arrived before the task of a descriptor accepted
       anew for that slot.
     - high
     - The sequencer renews a slot in the cycle after it gives the slot a
       bank, and the ingest forgets it then. An expiry of the slot records
       reaches the ingest, which forgets every remembered slot, so estimates
       that arrive after a pause wait for their task (section 5.4).
     - ``test_top_recovery.py`` case ``renewed_slot_estimates_first``.
       ``test_ingest.py`` cases ``remembered_group_before_renew`` and
       ``expiry_forgets_drained_slot``.
   * - P3
     - A stream joining an older late slot whose bank was released on a
       declared count of zero was served from the fallback bank.
     - medium
     - A late slot records, for the stream still to reach it, whether that
       stream remembered the slot or a later one as finished on a count of
       zero when the slot was declared (section 5.2).
     - ``test_top_recovery.py`` cases ``zero_count_join_downlink_first``,
       ``zero_count_join_uplink_first`` and
       ``zero_count_after_declaration``.
   * - P4
     - A first form of the P2 fix held the groups of a remembered slot
       while no group was expected. The estimates of a slot declared late
       just before a pause then waited through it and muted the first slots
       after it, and a drain at the expiry reached only the first of several
       waiting groups.
     - high
     - The groups of a remembered slot are drained as they arrive, as
       before, and the fix of P2 rests on the renew and the expiry alone
       (section 5.4).
     - ``test_top_recovery.py`` cases ``late_estimates_across_pause_200``,
       ``late_estimates_across_pause_256``,
       ``late_estimates_two_groups_pause_200`` and
       ``late_estimates_two_slots_pause_200``.
   * - P5
     - Two banks posted ahead before a pause of about 100 slots were held
       for the streams, so the first slot after the pause was late. This
       also happened when a descriptor taken just after the expiry was
       still the last accepted slot.
     - medium
     - The drop keeps only banks of the 63 slots before the new slot, and a
       slot 64 to 127 after the last accepted one drops as a slot compared
       with no earlier slot does (section 4.1).
     - ``test_top_recovery.py`` cases ``two_ahead_banks_pause`` and
       ``two_ahead_banks_one_expiry``.
   * - P6
     - After a pause of 256 slots, a slot with the number of a slot left
       open or complete before the pause was served with the old weights.
     - medium
     - With no earlier slot, a descriptor of the open slot continues it
       only when its groups follow on, and a bank of the descriptor's own
       number that no stream has started is dropped while it waits.
     - ``test_top_recovery.py`` cases ``same_number_open_256`` and
       ``same_number_complete_256``.
   * - P7
     - Slots posted before a pause outlived it. With a descriptor lead of
       three, a descriptor still waiting at the head when the streams
       stopped kept the banks of the two slots before it, and after a pause
       of 256 + k slots the banks posted ahead lay within 63 slots before
       the first new slot. The dispatched groups of a slot left open were
       still expected, so estimates sent before the first descriptor after
       the pause were drained with ``GROUP_ORDER``. In each case the first
       slot after the pause was late and left as zeros.
     - high
     - The first expiry after a symbol decision starts a pause. It drops
       every bank that no stream has started, closes the open slot and
       discards the queued descriptors, whose slots are named to the ingest
       (sections 4.1 and 5.2).
     - ``test_top_recovery.py`` cases ``posted_ahead_pause_68``,
       ``posted_ahead_pause_250``, ``posted_ahead_pause_260`` and
       ``estimates_first_pause_253``. ``test_job_seq.py`` cases
       ``pause_start_drops_unstarted_banks``,
       ``pause_discards_queued_descriptors``,
       ``second_expiry_drops_nothing`` and
       ``expiry_after_reset_drops_nothing``.
   * - P8
     - The estimates of a slot abandoned by a drop and posted again were
       drained while its descriptor waited for a bank, because the ingest
       forgot the slot only when the slot was given a bank. The slot then
       left as zeros.
     - high
     - The ingest forgets a remembered slot in the cycle after a descriptor
       of it is pushed while neither stream has started that slot or a
       later one (section 5.4).
     - ``test_top_recovery.py`` cases ``open_slot_caught_up_252`` and
       ``remembered_slot_posted_behind``. ``test_ingest.py`` cases
       ``forget_frees_slot``, ``forget_with_abandon_keeps_slot``,
       ``forget_with_start_beat``, ``forget_names_one_slot`` and
       ``forget_with_renew``. ``test_job_seq.py`` case ``forget_on_push``.
   * - P9
     - A first form of the P7 fix held the head of the queue in every cycle
       of an expiry. With ``SLOT_TIMEOUT`` at 1 every cycle is one, so no
       descriptor was ever taken.
     - high
     - Only the start of a pause holds the head, and an ordinary expiry
       again keeps the last accepted slot of a descriptor accepted in its
       cycle (sections 4.1 and 5.2).
     - ``test_job_seq.py`` cases ``short_slot_timeout`` and
       ``no_take_in_expiry_cycle``.
