..
   ===========================================================================
   verification.rst
   Formal model, assumptions and proved properties
   ===========================================================================

##########################################
Ivinghoe-MIMO Formal Verification
##########################################

1. Formal Model
===============

The slot and bank rules of the Interface Specification, sections 4, 5, 8.6
and 10, and its register, error, power counter and reset rules are proved on
the RTL with SymbiYosys. Six models are built with Yosys and ``read_slang``,
each at the layout preset except the power manager.

* The job sequencer (``ivm_job_seq`` with its parts and ``ivm_fifo``), once
  for each build (``WEIGHTS_ONLY`` 0 and 1).
* The weight store (``ivm_weight_store``) alone, with a stand-in for the RAM
  wrapper that holds no words, so only control is proved.
* The apply loader (``ivm_apply_loader``) alone.
* The register file (``ivm_regs``) with the descriptor queue of the
  sequencer (``ivm_job_seq_intake`` with ``ivm_fifo``), once for each build.
* The power manager (``ivm_power_mgr``) at the full preset, with six column
  gates and 32-bit counters.
* The register bridge (``ivm_axil_cdc``) with both of its clocks and resets,
  in which every flop of the bridge can miss a change of its input just
  before its clock edge (section 2).

The descriptor queue FIFO (``ivm_fifo`` at depth 16) is proved on its own for
order, with one data bit and one followed entry. One bit is enough because
the FIFO never reads its data.

The properties are the concurrent assertions at the end of the RTL modules.
Each is a single boolean expression sampled at ``clk`` and disabled while
``rst_n`` is low, so that Verilator checks the same text in every simulation
that contains the module and Yosys reads it for the proof. The formal flow
defines ``FORMAL``, which leaves out the few assertions that use sequence
operators. Properties that compare with an earlier cycle use a register of
the assertion section, reset like the design. Supporting invariants that hold
only in the environment below are kept in the environment files in
``formal/`` and are proved together with the design properties.

Slot numbers keep their full 8 bits, and the queue its depth of 16. No width
is reduced, so the 64-slot record window and the serial comparison modulo 256
are in the proof as built.

The register file and the power manager are checked against the rules of the
Interface Specification, sections 3, 3.1, 3.2, 7.10.3 and 9. Their properties
are written in the environment files as a model of the registers, which the
RTL must match in every cycle and at every read. Both units are read with
``SYNTHESIS`` defined, because ``read_slang`` cannot read the implications of
their assertion sections, so those assertions run in simulation only. Every
counter keeps its 32 bits.

The register bridge is checked against the reset rules of the Interface
Specification, section 6, by properties on its ports, written in its
environment file, each a single expression sampled at one of its two clocks.
It is read with ``SYNTHESIS`` defined for the same reason.

2. Environment
==============

Every input is free in every cycle except for the rules below, which the
neighbouring units follow. The first cycle is in reset, and a reset may come
at any later cycle.

.. list-table:: Environment of the job sequencer
   :header-rows: 1
   :widths: 50 50

   * - Rule
     - Reason
   * - A descriptor is pushed only while the queue is not full.
     - The register file answers a full queue itself (section 4).
   * - One symbol request is outstanding at a time, and a stream asks for
       its next symbol only after its previous symbol has ended.
     - The apply loader asks for the bank of a symbol and waits for the
       answer (section 7.6).
   * - A symbol ends only after its request has been answered.
     - ``sym_end`` follows the last weight read of the symbol (section 7.6).
   * - A group is reported written only once, and only for a group
       dispatched into the writing bank of its slot.
     - The weight store accepts writes only into the writing bank of their
       slot (section 10).
   * - Weights-only build: a bank is released only while complete.
     - The master releases a bank after the status record of its slot
       (section 8.6).

The calibration control from the register file (``cal_ctrl``) is free in
every cycle, so a commit can rise, fall and rise again at any cycle, although
the register file holds it until the take. The symbol ports of the weights-only build and the release port of the
inline build are tied off as in the two tops.

Note that the second rule keeps symbol decisions at least three cycles
apart, and the window invariants of the proof use that spacing. A stream record
written outside the slot record window is dropped one cycle later, and a
second decision in that cycle could move the newest slot so that the record
falls inside the window again, ahead of the newest slot. This failed without
the rule before stream records later than the newest slot were dropped as
well, and it has not been run without the rule since. The apply loader never
asks that fast.

The register file is checked in its access cycle, the core cycle after the
request on the register bus, in which it acts on the request. This is the
cycle of a write in the Interface Specification, section 3.1. A unit report
reaches the log and the counters in the next cycle, and a saturation flag
reaches ``CNT_SATURATION`` two cycles after ``SAT_ANT`` and ``SAT_LANE``. The
unit status ports are free in every cycle, with any increment that their
fields can carry, except for the rules below. The build differences of
``ivm_core`` and the two tops are copied into the environment. In the
weights-only build the register window sees a full queue and the apply status
is zero, and in the inline build the master status is zero.

.. list-table:: Environment of the register file
   :header-rows: 1
   :widths: 50 50

   * - Rule
     - Reason
   * - One request is in flight on the register bus. The next request may
       come in the cycle of the response.
     - The register bridge waits for each response (section 10). It starts
       the next request one cycle later than the rule allows.
   * - Each source reports only its own codes: the sequencer 1, 2, 8 and 9,
       the ingest 4 and 5, the apply array 6, 7 and 10, the write-out and
       the fetch of the master 11. The register file reports 3, 12 and 13
       itself.
     - Interface Specification, section 9.
   * - The sequencer takes only a valid head of the queue.
     - A take follows the acceptance decision on the head (section 4.1).
   * - The sequencer pulses ``cal_take`` only while ``cal_ctrl.commit`` is
       set, and the engine pulses ``cal_loaded`` once after each take.
     - The sequencer takes a waiting commit, and the engine copies the table
       of each take once (section 3.2).
   * - Weights-only build: the ring pushes only into a queue that is not
       full.
     - A fetched ring entry waits for room in the queue (section 8.3).

The inputs of the power manager (``FORCE_ON``, ``FREEZE``, the clear and
every activity input) are free in every cycle.

The 32-bit limits cannot be reached from reset in a bounded run, because a
counter needs up to 2^32 events and the window 2^32 - 1 cycles. The
``cover_limits`` tasks therefore start from any state in which every property
holds, with the properties assumed, and reach the saturating step, a clear at
the limit and the full window. They show that these cases lie in the state
space of the induction, not that a run from reset reaches them in a bounded
number of cycles.

The weight store is proved under the rules that the job sequencer clears a
bank only while it is writing, that the engine writes each group once per
slot with its active users on distinct lanes, that no macro sees a read and
a write in one cycle, and that requests stay inside the configured sizes.
The apply loader is proved under the rules that an answer follows a taken
request, that weight and side responses come ``WS_READ_LATENCY`` cycles after
their requests, that the later groups of a symbol come after its first group
and before its end, and that a symbol ends only while the loader is not
working on that stream.

The register bridge is proved with its two clocks and two resets, and each
step of the model stands for a short interval of time. Each clock changes
level at free steps and holds a level for one or two steps, so either clock
can run up to twice as fast as the other and their edges fall in any order.
Every flop of the bridge, its synchronizers included, is mapped for the proof
to a flop that takes at its clock edge the input of the step before the edge
or, chosen freely for each bit in each cycle, the input of the step before
that (``formal/ivm_late_sample.v``). A change of the input in the last step
before the edge is therefore taken by some bits and missed by others, as in
the setup window of a real flop. This is how the model shows a register that
an asynchronous reset clears at once, or a signal from the other clock, met
by its neighbours at one edge. An input that changes only at edges of its own
clock is stable for both steps, so synchronous logic is unchanged. The
release of an asynchronous reset can likewise be seen one step late, as
inside the recovery window. The rules of the bridge environment are listed
below.

.. list-table:: Environment of the register bridge
   :header-rows: 1
   :widths: 50 50

   * - Rule
     - Reason
   * - The bus reset is free in every step. It is asserted in the first step
       and stays asserted until the core has left reset.
     - The bus reset may come alone at any time (Interface Specification,
       section 6).
   * - The core reset is the synchronized one of ``ivm_core``. It is
       asserted until the first ``clk`` edge and never again.
     - The proof is about the bus reset. Core resets under traffic are run
       by the register testbench.
   * - Each channel of the bus master holds its valid and payload until the
       handshake, and the master starts from idle after a bus reset.
       ``bready`` and ``rready`` are free.
     - AXI4-Lite. The master shares the bus reset.
   * - The register file takes one access at a time and answers it two to
       four cycles after the request, with free read data and error.
     - ``ivm_regs`` answers two cycles after the request, and later for a
       calibration window write (section 3.2).

The field checks compare bit 0 of the address, write data and strobes. Every
bit of a field passes the same logic with the same enable and takes its own
late sample, so bit 0 stands for each bit, and the other bits drop out of the
model.

Note that the bus reset reaches every flop of the bus half in the same step
of the model. A request toggle that is set at an edge and cleared by the bus
reset in the next step is therefore in the model, but only with the fields
of one request. In silicon the reset can reach the flops that decide the
issue just before that edge and the toggle just after it, which gives such a
toggle with fields loaded in part. The bridge keeps it from the core by the
third stage of its request synchronizer, so that a toggle changed by the bus
reset reaches ``start`` only after the link has fallen there. The model does
not show that case itself.

3. Properties
=============

The properties are grouped below by the rule that they show.

.. list-table:: Job sequencer properties
   :header-rows: 1
   :widths: 40 30 30

   * - Rule
     - Property
     - Module
   * - No slot mixes weights of two banks
     - The bank pointer of a stream never changes inside a slot, and a lost
       pointer stays lost. A symbol in flight and an answer name a complete
       bank.
     - ``ivm_job_seq_stream``, ``ivm_job_seq``
   * - A bank is swapped in only at the first symbol of a slot, and only
       when complete
     - A new pointer appears only with a symbol that begins a slot of that
       stream, and it names a complete bank. A swap names the bank of the
       new slot.
     - ``ivm_job_seq_stream``
   * - A late slot leaves the previous bank in force and raises the error
     - A declared slot takes the fallback bank, and ``LATE_JOB`` enters the
       error queue, which never overflows. The fallback stays complete until
       each stream that carries symbols of the late slot has reached it.
     - ``ivm_job_seq_stream``, ``ivm_job_seq``, ``ivm_job_seq_err``
   * - A bank is rewritten only when neither stream can use it
     - A bank is handed out only when free and cleared only while writing.
       A free or writing bank is named by no pointer and no symbol in
       flight. A complete bank is released only without a hold, or in the
       weights-only build only by the master. Tasks go only into the
       writing bank of their slot, and never in the cycle that abandons it.
     - ``ivm_job_seq_bank``, ``ivm_job_seq``
   * - Descriptors are taken in order, and each gets one outcome
     - A take is exactly one of accept and reject, and only of a valid head.
       Every pushed descriptor gets exactly one take response, and exactly
       the committed ones are reported accepted. The FIFO hands out every
       entry once, in order.
     - ``ivm_job_seq``, ``ivm_job_seq_intake``, ``ivm_fifo``
   * - Slot records stay inside the window
     - A record outside the window was written in the same cycle, the newest
       slot is the slot of a stream, and neither a stream nor a remembered
       late slot is past it. An expiry leaves no record and no newest slot
       (``slot_expiry``), forgets the last accepted slot unless a descriptor
       is accepted in its cycle, and marks only a complete bank whose slot a
       stream has started. A drop marks only a bank that no stream has
       started, and a dropped complete bank is released at once.
     - ``ivm_job_seq_stream``, ``ivm_job_seq``
   * - A pause ends what software posted before it (Interface
       Specification, section 5.2)
     - No descriptor is taken at the start of a pause, which leaves no open
       slot and every bank free, started or marked for a drop. A discard is
       made exactly while one is due for a descriptor queued at that start,
       each names its slot in an abandon and none is rejected. A writing
       bank is freed only by an abandon of its slot that is no discard. A
       forget follows exactly the pushes of slots that no stream has
       reached and names the slot pushed, and the weights-only build
       neither discards nor forgets.
     - ``ivm_job_seq``, ``ivm_job_seq_intake``
   * - A calibration commit binds to whole banks (section 5.7)
     - Every task into a bank carries the row, enable and count of the first
       task into that bank (``cal_one_binding``). The commit count equals
       the number of take pulses since reset (``cal_count_steps``). A take
       pulse follows a bank assignment made with the commit set
       (``cal_take_assign``), and only the first task into a newly assigned
       bank carries the take (``cal_take_first``), so a bank passes at most
       one take to the ingest. A take withdrawn with its task rides on the
       next load, which assigns a bank (``cal_take_carry``), and a take not
       yet handed to the ingest waits either on the task in dispatch or in
       that carry, never in both (``cal_take_kept``). The first four
       are stated on the ports in the environment, and ``ivm_job_seq`` states
       each rule again on its own signals (``cal_bank_binding``,
       ``cal_take_count``, ``cal_take_commit``, ``cal_take_first``,
       ``cal_take_kept``), so the simulations check them too.
     - ``ivm_job_seq``, ``ivm_job_seq_dispatch``

The fallback property failed from reset in the sequencer testbench (case
``far_jump_before_late_slot``) until a symbol that sets the newest slot back
also dropped the remembered late slots ahead of it (Interface Specification,
section 5.2).

``cal_take_kept`` did not close by induction while the dispatch stage moved
the take of every withdrawn task into its carry, including a task that the
ingest took in the withdraw cycle. That take would then reach the engine
twice, and the second copy could write a newer shadow table into a row still
in use. A task taken in that cycle now keeps its take, which the ingest
passes on (Interface Specification, section 5.4). No simulation had reached
the case, and it was not run from reset.

.. list-table:: Weight store and apply loader properties
   :header-rows: 1
   :widths: 40 60

   * - Module
     - Property
   * - ``ivm_weight_store``
     - A weight word or side entry lands only in a writing bank whose slot
       matches the write. A clear empties the scheduled map, and a side
       write in the clear cycle lands after it. The gain and error sums of a
       lane carry past the 24 bits of a gain and never wrap at 32 bits. No
       free bank is read.
   * - ``ivm_apply_loader``
     - Weight and side reads go only to the bank given to the open symbol of
       their stream, and the bank of a stream never changes inside a
       symbol.

The port rules below are proved in the environment files and assumed by
the equivalence proofs of the Mutation Table (section 3), where the
neighbouring unit is not part of the model.

.. list-table:: Port rules proved for the mutation table
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Property
   * - ``ivm_job_seq``
     - A bank leaves the free state only in a cycle in which its ``clear`` is
       asserted, and no rejection is answered in a cycle with a ``clear``.
       Both builds.
   * - ``ivm_weight_store``
     - A side read is answered exactly two cycles after its request, and the
       answer holds its value until the next answer.

The register file properties are listed below. Each holds in both builds
unless the row says otherwise.

.. list-table:: Register file properties
   :header-rows: 1
   :widths: 30 70

   * - Rule (Interface Specification)
     - Property
   * - W1C against a hardware update (section 3.1)
     - ``ERR_STATUS`` and ``IRQ_STATUS`` hold the expected bits in every
       cycle. A bit that hardware sets in the cycle of its write-one-to-clear
       stays set, and a bit is cleared only in a byte whose strobe is set.
   * - Re-arming of ``ERR_FIRST`` (sections 3.1 and 9)
     - A write that leaves ``ERR_STATUS`` at zero, not counting the bits set
       in its cycle, clears the record, and an event of that cycle becomes
       the new record. Otherwise the record holds the first event after
       ``ERR_STATUS`` was last cleared to zero.
   * - RC write against an increment (sections 3 and 3.1)
     - Each of the 34 counters (``ERR_COUNT`` to ``CNT_SOLVE_SAT``,
       ``SAT_ANT[0..7]``, ``SAT_LANE[0..15]``) equals its expected value in
       every cycle. A write clears it to the increment of its cycle, whatever
       its strobes, and otherwise it adds its increment and stops at
       0xFFFF_FFFF.
   * - Several sources in one cycle (section 9)
     - Every event sets its bit, ``ERR_COUNT`` adds the number of events,
       ``IRQ_STATUS[0]`` is set, and the record takes the event with the
       lowest code.
   * - Push into a full queue (sections 3.1 and 4)
     - A push in a cycle in which 16 descriptors are queued is answered
       SLVERR, also when a descriptor is taken in that cycle. It logs
       ``QUEUE_FULL`` with the slot and first group of the staged word 0 and
       leaves ``DESC_LEVEL`` as the take makes it. Any other push is answered
       OKAY and enters the queue. ``STATUS[5]`` reads the full queue. In the
       weights-only build every push is refused and ``STATUS[5]`` reads 1.
   * - Reads and responses (sections 3 and 10)
     - Every request is answered once, a window write two cycles later
       than other accesses. A read of ``IRQ_ENABLE``, ``IRQ_STATUS``,
       ``ERR_STATUS``, ``ERR_FIRST``, ``DESC_DATA[0]``, ``DESC_LEVEL``, a
       counter, ``CAL_CTRL``, ``CAL_STATUS`` or ``CAL_COEF[a]`` returns the
       expected value with unused bits zero and OKAY, and a read of an RC
       counter leaves it unchanged. ``irq`` is ``|(IRQ_STATUS & IRQ_ENABLE)``
       of the cycle before.
   * - Calibration table and range (section 3.2)
     - The shadow table equals the model in every cycle, and the range
       check pipeline holds the write of the model. A window write whose
       merged value has ``I^2 + Q^2`` above 2^28 is answered SLVERR, logs
       ``CAL_RANGE`` with the antenna index and leaves the entry as it was.
       Any other window write while ``PENDING`` is clear is stored and
       answered OKAY.
   * - Table scale (Numerics Specification, section 15.1)
     - The three headroom bits of every entry equal those of the model,
       taken from the squares of the range check, and ``cal_shift`` equals
       the number of bits set in every entry, one cycle after the table.
   * - Commit and pending (section 3.2)
     - ``ENABLE``, ``PENDING``, the commit and its enable equal the model in
       every cycle. No write changes the table while ``PENDING`` is set, and
       ``PENDING`` falls only after a ``cal_loaded`` report. A
       ``CAL_CTRL`` or window write while ``PENDING`` is set is answered
       SLVERR and logs ``CAL_PENDING``. ``cal_ctrl.commit`` rises only after
       a commit write, implies ``PENDING``, and is clear in the cycle after
       ``cal_take``.

The Interface Specification does not say which event ``ERR_FIRST`` records
when the write-out and the fetch of the master both report code 11 in one
cycle. The RTL records the write-out event, and the property accepts either.
Neither does it give the cycle in which a refused push reaches the log. The
model logs it in the access cycle of the push, as the RTL does.

The model takes the squares ``I^2`` and ``Q^2`` of a window write from the
register file, and checks their sum, the comparison with 2^28, the strobe
merge, the index and everything that follows. With squares of its own, the
induction of ``prove_inline`` was still undecided when the task stopped at its
time-out of 900 s. The squaring is therefore checked by the register
testbench (``dv/tests/regs/test_regs_cal.py``), at the boundary values of the
Interface Specification, section 3.2, and at random words, and not in the
proof. The headroom bits of the table scale are compared with the same
squares, so their thresholds are checked by the testbench as well, at both
sides of each bound.

The power counter properties are listed below.

.. list-table:: Power counter properties
   :header-rows: 1
   :widths: 30 70

   * - Rule (Interface Specification, section 7.10.3)
     - Property
   * - Counting
     - In every cycle with ``FREEZE`` clear and the window not full,
       ``PM_WINDOW`` adds one and each ``PM_COLUMN[c]`` and ``PM_UNIT[u]``
       adds one if its enable was asserted in the cycle before.
       ``PM_STATUS`` shows the enables of the cycle before.
   * - Clear
     - A clear sets every counter to zero, and a count in its cycle is lost.
   * - Full window
     - At ``PM_WINDOW`` = 0xFFFF_FFFF every counter holds until a clear. No
       counter exceeds ``PM_WINDOW``, so none wraps.
   * - Columns above the preset
     - ``PM_COLUMN[6]`` and ``PM_COLUMN[7]`` stay zero.

The register bridge properties are listed below. A request is open on the
bus from its handshake, both halves for a write, until its response is
taken, and a bus reset closes it. A request is due at the register file from
its handshake until it reaches the register file, and a bus reset leaves it
due, because a request that the core has taken completes there.

.. list-table:: Register bridge properties
   :header-rows: 1
   :widths: 30 70

   * - Rule (Interface Specification, section 6)
     - Property
   * - Every accepted request is answered exactly once
     - A response is raised only for an open request (``answer_write``,
       ``answer_read``), so none is answered twice or without a request.
   * - The register port accepts again after a bus reset
     - ``awready`` or ``arready`` is high by the fourth ``s_axil_aclk`` edge
       after the twelfth ``clk`` edge that follow the release
       (``ready_bound``).
   * - A bus reset never alters an access
     - Every access at the register file is a due request of its kind and
       carries the fields of the last such request accepted, and it ends
       that request's due state, so a request reaches the register file at
       most once (``access_write``, ``access_read``). A read carries zero
       data and strobes. One access is open at a time (``access_single``).
   * - A request that the core has not taken never reaches the registers
     - From the fourth ``clk`` edge after a bus reset is asserted, no access
       reaches the register file until the bus accepts a new request
       (``access_cut``).

``STATUS_COUNT`` wraps at 2^32 by the Interface Specification, section 8.2,
and is not checked here.

The following properties are not in an unbounded proof.

* The order checks of the intake (the followed descriptor, and the push
  count of the head). They compare against the queue contents, which the
  induction cannot see, so they are checked in simulation and the order is
  proved on ``ivm_fifo`` instead.
* The carry of the gain and error sums, which depends on the number of
  groups written since the clear. It is checked for 8 cycles from reset and
  by the weight store testbench (``dv/tests/weight_store``). The bound of
  each sum by its scheduled groups, which keeps the sums from wrapping, is
  checked in simulation only.
* No free bank is read, an input rule of the weight store, checked in
  simulation. The sequencer proves that a symbol's bank stays complete until
  the symbol ends, and the loader proves that it reads only that bank while
  the symbol is open.
* The field checks of the register bridge (``access_write`` and
  ``access_read``). ``abc pdr`` did not close them in 25 minutes, so they
  are a bounded run of 48 steps, which holds a bus reset that meets an
  access in the core (section 4).
* That every complete request on the register port is answered. A bound on
  the wait, counted in ``s_axil_aclk`` edges, did not close in 25 minutes of
  ``abc pdr`` and is not in the model. The register testbench waits for
  every response under core and bus resets (``dv/tests/regs/test_regs.py``,
  case ``reset_stress``), and ``ready_bound`` shows that the port accepts
  again.
* A core reset of the register bridge after the first ``clk`` edge. The
  register testbench runs it under traffic.

4. Results
==========

``make formal`` runs the tasks below, two at a time, and fails on a failed or
undecided proof, a failed bounded check and an unreached cover.

.. list-table:: Formal tasks
   :header-rows: 1
   :widths: 30 30 40

   * - Task
     - Engine
     - Result
   * - ``ivm_job_seq`` ``prove_inline`` (without the fallback property)
     - k-induction, smtbmc with Yices
     - proved at depth 3
   * - ``ivm_job_seq`` ``prove_weights``
     - k-induction, smtbmc with Yices
     - proved at depth 3
   * - ``ivm_job_seq`` ``prove_late`` (every sequencer property, with the
       fallback property)
     - k-induction, smtbmc with Yices
     - proved at depth 5
   * - ``ivm_fifo`` ``prove``
     - PDR (ABC)
     - proved
   * - ``ivm_bank_swap`` ``prove_store``, ``prove_loader``
     - PDR (ABC)
     - proved
   * - ``ivm_bank_swap`` ``bmc_store``
     - BMC, smtbmc with Yices
     - no failure in 8 cycles
   * - ``ivm_regs`` ``prove_inline``, ``prove_weights``
     - k-induction, smtbmc with Yices
     - proved at depth 5
   * - ``ivm_power_mgr`` ``prove``
     - k-induction, smtbmc with Yices
     - proved at depth 2
   * - ``cover_inline``, ``cover_weights``, ``ivm_fifo`` ``cover``,
       ``cover_store``, ``cover_loader``
     - smtbmc with Yices
     - every cover reached
   * - ``ivm_regs`` ``cover_inline``, ``cover_weights``, ``cover_queue``
       (a push into a full queue beside a take, 35 cycles from reset)
     - smtbmc with Yices
     - every cover reached
   * - ``ivm_regs`` ``cover_limits``, ``ivm_power_mgr`` ``cover``,
       ``cover_limits``
     - smtbmc with Yices, ``cover_limits`` from a state of the proof
     - every cover reached
   * - ``ivm_axil_cdc`` ``prove_access`` (``access_cut``,
       ``access_single``), ``prove_answer`` (``answer_write``,
       ``answer_read``, ``ready_bound``)
     - PDR (ABC)
     - proved
   * - ``ivm_axil_cdc`` ``bmc_fields`` (``access_write``, ``access_read``)
     - BMC, smtbmc with Yices
     - no failure in 48 steps
   * - ``ivm_axil_cdc`` ``cover`` (a bus reset that meets an access in the
       core, the port accepting again after it, and a later write answered
       OKAY)
     - smtbmc with Yices
     - every cover reached

Each property of the register file and the power counters was run against
a fault planted in a copy of the RTL, one fault at a time. Every fault made
its task fail, either with a trace from reset within the depth of the base
case or with an induction step that no longer closes, which ``make formal``
reports as undecided. The faults and the properties that failed are listed
below.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 45 35 20

   * - Fault
     - Failed property
     - Outcome
   * - The queue is judged full after a take of the same cycle
     - ``push_response``, ``queue_level``, ``err_status_clear``
     - induction
   * - A W1C clear wins over a set of ``ERR_STATUS`` in its cycle
     - ``err_status_clear``
     - trace
   * - The same for ``IRQ_STATUS``
     - ``irq_status_clear``
     - trace
   * - Re-arming counts the bits set in the write cycle
     - ``err_first_record``
     - induction
   * - Re-arming drops the event of the write cycle
     - ``err_first_record``
     - trace
   * - An RC write drops the increment of its cycle
     - ``counter_value``
     - trace
   * - A counter wraps at 2^32
     - ``counter_value``
     - induction
   * - The record takes the highest code
     - ``err_first_record``
     - trace
   * - ``ERR_COUNT`` adds one per cycle whatever the number of events
     - ``counter_value``
     - trace
   * - Only the lowest code of a cycle sets its ``ERR_STATUS`` bit
     - ``err_status_clear``
     - trace
   * - The fetch errors of the master are dropped (weights-only build)
     - ``counter_value``
     - trace
   * - A push is taken in the weights-only build
     - ``push_response``, ``counter_value``, ``err_status_clear``
     - trace
   * - A refused push records the last group instead of the first
     - ``err_first_record``
     - induction
   * - ``irq`` is not registered
     - ``irq_output``
     - trace
   * - ``PM_WINDOW`` never reads full and wraps
     - ``pm_window``, ``pm_unit``, ``full_window_hold``
     - induction
   * - The unit counters keep counting in a full window
     - ``pm_unit``, ``full_window_hold``
     - induction
   * - A count wins over a clear of the column counters
     - ``pm_column``
     - induction

The faults of the calibration registers below were each planted in a copy
of ``ivm_regs_cal`` and run in a bounded check of 12 cycles from reset with
the properties of the inline build. Every one failed with a trace, in which
the properties below failed first.

.. list-table:: Planted calibration faults
   :header-rows: 1
   :widths: 45 55

   * - Fault
     - Failed properties
   * - A window write while ``PENDING`` is set is checked and stored
     - ``bus_response``, ``cal_check_stages``, ``cal_write_response``,
       ``err_first_record``, ``counter_value``
   * - ``PENDING`` falls at the take instead of the copy
     - ``cal_pending_hold``, ``cal_control_value``
   * - The commit stays set after the take
     - ``cal_commit_take``, ``cal_control_value``
   * - A magnitude of exactly 1.0 is refused
     - ``cal_write_response``, ``err_status_clear``, ``counter_value``
   * - The strobes are ignored when a window write is merged
     - ``cal_check_stages``
   * - A ``CAL_CTRL`` write while ``PENDING`` is set is carried out
     - ``cal_commit_take``, ``cal_control_value``

In ``make formal`` the register bridge tasks took 16 s (``prove_access``),
6 s (``prove_answer``), 192 s (``bmc_fields``) and 61 s (``cover``), and the
whole target 337 s, with other work on the machine at a load average of
about 8.

The register bridge tasks were run against the faults below, each in a
copy of ``ivm_axil_cdc``. The first is the bridge before its core half saw
the bus reset through a synchronizer.

.. list-table:: Planted register bridge faults
   :header-rows: 1
   :widths: 50 30 20

   * - Fault
     - Failed property
     - Outcome
   * - The link reset clears the ready flag that ``start`` reads, so a bus
       reset in the setup window of the edge that takes a request reaches
       ``busy_q``, ``core_valid_q`` and the request fields differently
     - ``access_read`` (a write reaches the register file as a read with
       ``busy_q`` clear), ``ready_bound`` (``busy_q`` set with no access, so
       the port stays closed)
     - traces of 35 and 67 steps
   * - The request toggle synchronizer has two stages, as many as the link
       synchronizer
     - ``access_read``
     - trace of 39 steps

5. Gate-Level Checks
====================

``make gls`` runs two checks on the netlist that the flow's synthesis step
writes for one build at the layout preset. The weights-only build is the
default (``make synth-ivm_top_weights PRESET=LAYOUT``), and
``make gls GLS_TOP=ivm_top`` checks the inline build after
``make synth-ivm_top PRESET=LAYOUT``. This netlist is taken before
placement, so it has no clock tree, no repair buffers and no scan. The macros
are simulated with the models in ``syn/asap7`` in both checks, and timing is
ignored, so every cell has zero delay.

The reset check simulates the standard cells with the RVT behavioral models
of the ASAP7 PDK at the typical corner. Verilator needed more than 11 GB to
elaborate these models at this size, so for the top-level test Yosys replaces
every cell by the function of its typical-corner Liberty view and flattens
the netlist. A cell without a function leaves an undriven net, which fails
the Yosys check. Liberty gives no function for a clock gate, so
``ICGx1_ASAP7_75t_R`` takes the project model in that netlist.

The target fails when a tool, a cell model or the netlist is missing, or when
the port widths of the reset testbench differ from those of the netlist. It
is run outside CI, because it needs the synthesized netlist.

The two checks are listed below. Each top-level test is a case of the RTL
suite that drives and reads the top ports only, so the same case also runs
in ``make test``.

.. list-table:: Gate-level checks
   :header-rows: 1
   :widths: 20 15 35 30

   * - Check
     - Simulator
     - Stimulus
     - Pass rule
   * - Top-level test (``make gls-test``)
     - Verilator, two-state, random initial values
     - Weights-only build: case ``zero_noise`` of the records test, one
       slot of five groups in three descriptors. Inline build: case
       ``ports_only_slot`` of the nulling test, one slot of three groups
       with 0, 3 and 8 nulls, then one downlink and one uplink symbol
     - Weights-only build: every word of every group record and the status
       record equal the Python model, the error registers and ``irq`` are
       as expected, and the ``m_axi`` checks of the testbench see no
       violation. Inline build: every beat of ``m_ant`` and ``m_layer``
       (data, ``tuser`` with the SINR codes, ``tlast``) equals the model,
       and the error and rank counters read the model values
   * - Reset from unknown state (``make gls-reset``)
     - Icarus Verilog, four-state, every flop, latch and RAM word starting
       at X
     - Both resets held low for 32 core cycles with both clocks running,
       then released, with every input held at a known idle value and
       every ready input high
     - Every control output in the table below is 0 or 1 in each of the
       1,000 core cycles after the release, and the outputs that need a
       request stay low

The reset check samples the outputs below on every falling edge of ``clk``.
In the weights-only build the fixed fields of ``m_axi`` (ID, size, burst,
lock, cache, protection and QoS) must also hold the values of the Interface
Specification, section 8.1. Data, address and ``tuser`` outputs are only
reported when they carry X. The inline testbench has the two antenna ports
of the layout preset.

.. list-table:: Control outputs of the reset check
   :header-rows: 1
   :widths: 20 50 30

   * - Build
     - Outputs
     - Rule
   * - both
     - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
       ``s_chan_tready``, ``s_axil_bresp``, ``s_axil_rresp``
     - known
   * - both
     - ``s_axil_bvalid``, ``s_axil_rvalid``, ``irq``
     - known and low
   * - weights-only
     - ``m_axi_bready``, ``m_axi_rready``, ``m_axi_wlast``
     - known
   * - weights-only
     - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``
     - known and low
   * - inline
     - ``s_layer_tready``, ``s_ant_tready[p]``, ``m_layer_tlast``,
       ``m_ant_tlast[p]``
     - known
   * - inline
     - ``m_layer_tvalid``, ``m_ant_tvalid[p]``
     - known and low

The first run of the reset check found ``m_axi_wlast`` unknown in all 1,000
cycles. It was the ``last`` field of the head register of the write data
queue, which has no reset and is loaded only by the first write beat. The top
now holds ``m_axi_wlast`` low while ``m_axi_wvalid`` is low (Interface
Specification, section 8.1), and every control output and fixed field is
known from the first cycle after release.

The first inline netlist failed the reset check in the same way on
``m_layer_tlast`` and both bits of ``m_ant_tlast``. Each is driven by the
``last`` field of the head register of an output buffer (``ivm_fifo`` in
``ivm_apply_ul_out`` and ``ivm_apply_dl_out``), which has no reset and stays
unknown until the first beat. The other 17 control outputs are known from
the first cycle after release, and the valid outputs and ``irq`` stay low.
The results of the netlist synthesized before the change below are listed
in the following table.

.. list-table:: Reset check of the inline build at the layout preset
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Result
   * - Netlist (``make synth-ivm_top PRESET=LAYOUT``)
     - 851,702 cells (851,639 standard cells and 63 macros), 10,998
       ``DFFASRHQNx1``, 70,255 ``DFFHQx4``, 9 ``ICGx1``
   * - Reset check (``make gls-reset GLS_TOP=ivm_top``)
     - fail, ``m_layer_tlast``, ``m_ant_tlast[0]`` and ``m_ant_tlast[1]``
       unknown in 1,000 of 1,000 cycles

``ivm_top`` now holds ``m_layer_tlast`` and ``m_ant_tlast[p]`` low while the
matching ``tvalid`` is low (Interface Specification, section 2.3). On the
netlist synthesized with this change (851,844 cells) the reset check passes,
with all 20 control outputs known in each of the 1,000 cycles.

The netlists of the present RTL, with the registered reset copies of the
Interface Specification, section 6, were checked as listed below.

.. list-table:: Gate-level checks at this release
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Result
   * - ``make gls GLS_TOP=ivm_top`` on 868,306 cells
     - ``ports_only_slot`` passes in Verilator, and the reset check passes
       with all 20 control outputs known
   * - ``make gls`` on the weights-only netlist of 497,958 cells
     - ``zero_noise`` passes in Verilator, and the reset check passes with
       all 17 control outputs known and every fixed ``m_axi`` field at its
       value

An earlier weights-only reset testbench compared only 30 of the 42 bits of
the fixed ``m_axi`` fields, so the ID, size, burst, lock and the upper cache
bits of the write address channel were not checked. The run above is the
first with all 42 bits.

``make gls-test GLS_SIM=icarus`` runs the same test case on Icarus Verilog
with the PDK models, starting from X. It is not part of ``make gls``, because
it fails at this release by X pessimism of the gate netlist (known issue). In
the first cycle after the core reset is released, 239 reset flops take X,
among them bit 1 of the state of ``ivm_chan_ingest_match``. In that cycle the
state is idle and no channel beat or task is valid, so the RTL keeps the idle
state whatever the data, but the mapped next-state logic does not mask the
unreset data of the beat and task queues and of the current group. The
unknown value spreads from there, and ``m_axi_awvalid`` is X at 1,923.5 ns,
after the first descriptor has been fetched. The top-level test therefore
runs on two-state Verilator, where random initial values stand for the
unknown power-up state of the unreset flops.

Note that the concurrent assertions of the RTL are not in a netlist, so the
top-level test on gates relies on the checks of its testbench alone. A
two-state simulation cannot show an unknown value, which is why the reset
check runs on a four-state simulator.
