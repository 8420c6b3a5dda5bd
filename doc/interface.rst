..
   ===========================================================================
   interface.rst
   Ports, registers, descriptors and slot rules
   ===========================================================================

##########################################
Ivinghoe-MIMO Interface Specification
##########################################

1. Overview
===========

Ivinghoe-MIMO computes, for every group of four resource blocks (48
subcarriers), regularized zero-forcing downlink precoding weights and MMSE
uplink combining weights for up to 16 own-cell layers, after projecting out the
channels of up to 8 protected neighbor-cell users. The inline build applies
the weights to the layer and antenna sample streams. The weights-only build
writes them to memory through an AXI4 master instead (section 8). This
document specifies everything that is seen at the ports and registers of the
inline build (``ivm_top``) and of the weights-only build
(``ivm_top_weights``). The arithmetic of the weight engine is specified in the
Ivinghoe-MIMO Numerics Specification.

Every datapath unit runs on the core clock ``clk`` (368.64 MHz in the
reference flow). The AXI4-Lite register port runs on its own clock
``s_axil_aclk``, which is asynchronous to ``clk``.

The block is configured at elaboration time by the parameter ``CFG`` of type
``ivm_cfg_t``. Two presets are provided.

.. list-table:: Configuration presets
   :header-rows: 1

   * - Field
     - ``CFG_FULL``
     - ``CFG_LAYOUT``
     - Meaning
   * - ``NUM_ANT``
     - 64
     - 16
     - antennas, one engine lane each
   * - ``NUM_LAYER``
     - 16
     - 4
     - own-cell layers
   * - ``NUM_NULL``
     - 8
     - 8
     - neighbor-cell users that can be nulled
   * - ``NUM_GROUP``
     - 68
     - 68
     - groups in a carrier
   * - ``NUM_COLUMN``
     - 6
     - 2
     - layer columns of the apply array
   * - ``GROUP_SUBCARRIERS``
     - 48
     - 48
     - subcarriers in a group

The number of antenna ports is ``P = NUM_ANT / 8`` (8 at the full preset, 2
at the layout preset).

1.1 Operation
-------------

In normal operation of the inline build, software and the radio drive the
block as follows.

1. After both resets have been released, software reads ``ID`` and
   ``BUILD``, writes the engine parameters (``RANK_THRESHOLD``,
   ``COLLAPSE_RATIO``, ``PIVOT_FLOOR`` and ``DL_POWER_LIMIT``) and
   ``GROUP_ACTIVE`` if their reset values do not suit (section 3), sets
   ``IRQ_ENABLE`` and then sets ``CTRL.ENABLE``.
2. For every slot, software stages each descriptor in ``DESC_DATA`` and
   writes ``DESC_PUSH``. The last descriptor of the slot carries
   ``end_of_slot`` and the symbol counts of the slot (section 4).
3. The channel estimates of every group of the slot arrive on ``s_chan`` in
   group order (section 5.4). The engine writes the weights into a bank, and
   ``IRQ_STATUS[1]`` is set when the bank is complete (section 5.1).
   Software clears the bit by writing it as 1, as for every bit of
   ``IRQ_STATUS``.
4. The first symbol of the slot on ``s_layer`` or ``s_ant`` swaps the bank
   in for its stream and sets ``IRQ_STATUS[2]`` for the downlink or
   ``IRQ_STATUS[3]`` for the uplink (section 5.2). Every symbol opens with a
   ``symbol_start`` beat and carries ``48 GROUP_ACTIVE`` subcarriers
   (section 7.4). The weights of a slot must be complete before its first
   symbol on either stream, or the slot is declared late.
5. On an error interrupt, software reads ``ERR_STATUS`` and ``ERR_FIRST``,
   clears the bits of ``ERR_STATUS`` that it has handled and then clears
   ``IRQ_STATUS[0]`` (section 9). Clearing ``ERR_STATUS`` alone leaves
   ``irq`` asserted. Software then reads ``ERR_STATUS`` once more and
   handles any bit still set, because an error that arrives before
   ``IRQ_STATUS[0]`` is cleared raises no further interrupt. A repeat of a
   handled code that arrives before its bit is cleared shows only in
   ``ERR_COUNT``.

The weights-only build takes its descriptors from a ring in memory and
writes the weights to memory. Software drives it as follows.

1. After both resets have been released, software reads ``ID`` and
   ``BUILD`` (``BUILD[31]`` reads 1), writes the engine parameters as in
   the inline build, writes ``RING_BASE_LO``, ``RING_BASE_HI``,
   ``RING_SIZE``, ``STATUS_BASE_LO``, ``STATUS_BASE_HI`` and
   ``STATUS_SIZE`` (section 8.2), sets ``IRQ_ENABLE`` and then sets
   ``CTRL.ENABLE``.
2. For every slot, software writes each descriptor into the next ring entry,
   with the address of its group records in words 8 and 9, and then writes
   the index after the last filled entry to ``RING_PROD`` (section 8.3).
   The acceptance rules of section 4.1 apply, so ``layer_map`` must still
   give every active user a lane of its own although this build has no
   streams.
3. The channel estimates arrive on ``s_chan`` as in the inline build, and
   the master writes one record for every group (section 8.4).
4. When every record of a slot has been answered, the master writes the
   status record of the slot and ``IRQ_STATUS[1]`` is set (section 8.5).
   Several records, of slots or of fetch failures, can be written before
   software runs. Software clears ``IRQ_STATUS[1]``, reads
   ``STATUS_COUNT`` and then reads every record from the count that it last
   saw up to ``STATUS_COUNT - 1``. Record ``n`` is at entry
   ``n mod STATUS_SIZE`` (``STATUS_SIZE`` 0 is taken as 1), and software
   checks its ``status`` field, its phase bit and ``n`` in word 2. A record
   written after the clear sets ``IRQ_STATUS[1]`` again, so none is
   missed.
5. Errors are handled as in the inline build.

2. Ports
========

2.1 Clocks and resets
---------------------

The clock and reset ports are listed below. Both resets are active low,
asserted asynchronously and released synchronously inside the block.

.. list-table:: Clock and reset ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk``
     - in
     - core clock
   * - ``rst_n``
     - in
     - core reset, active low
   * - ``s_axil_aclk``
     - in
     - register port clock
   * - ``s_axil_aresetn``
     - in
     - register port reset, active low
   * - ``irq``
     - out
     - interrupt, level, active high, synchronous to ``clk``

``s_axil_aclk`` runs at no less than one sixth of the ``clk`` frequency.
Sections 2.2 and 6 hold within that range. With a slower register clock the
ready bound of section 6 no longer holds, and a write accepted at the bus
edge just before a core reset of one or two ``clk`` cycles can be answered
SLVERR and still take effect after the reset, although the core reset
clears every register (section 6).

2.2 Register port
-----------------

``s_axil`` is an AXI4-Lite slave on ``s_axil_aclk`` with 12-bit addresses
and 32-bit data. Its signals are listed below.

.. list-table:: Register port signals
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axil_awaddr``, ``s_axil_awprot``
     - in
     - 12, 3
     - write address, protection (ignored)
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - write address handshake
   * - ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - write data handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - write response
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_axil_araddr``, ``s_axil_arprot``
     - in
     - 12, 3
     - read address, protection (ignored)
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - read address handshake
   * - ``s_axil_rdata``, ``s_axil_rresp``
     - out
     - 32, 2
     - read data and response
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - read data handshake

One write and one read can be outstanding. Responses are OKAY (``2'b00``) or
SLVERR (``2'b10``).

2.3 Streams
-----------

All streams are AXI4-Stream on ``clk`` with ``tvalid``, ``tready``, ``tdata``,
``tuser`` and ``tlast``. ``tkeep`` and ``tstrb`` are not used. A complex sample
occupies 32 bits, with the real part in the low 16 bits and the imaginary part
in the high 16 bits, both signed two's complement. Lane ``i`` of a beat is
``tdata[32*i +: 32]``.

.. list-table:: Stream ports
   :header-rows: 1

   * - Port
     - Dir
     - ``tdata``
     - ``tuser``
     - Beat
   * - ``s_chan``
     - in
     - 512
     - 32
     - 16 antennas of one channel row
   * - ``s_layer``
     - in
     - 512
     - 16
     - one downlink subcarrier, 16 layer lanes
   * - ``m_layer``
     - out
     - 512
     - 144
     - one uplink subcarrier, 16 layer lanes
   * - ``s_ant``
     - in
     - ``P`` x 256
     - ``P`` x 16
     - one uplink subcarrier, 8 antennas per port
   * - ``m_ant``
     - out
     - ``P`` x 256
     - ``P`` x 16
     - one downlink subcarrier, 8 antennas per port

The antenna ports are packed arrays: ``s_ant_tvalid[p]``, ``s_ant_tready[p]``,
``s_ant_tlast[p]``, ``s_ant_tdata[p]`` (256 bits) and ``s_ant_tuser[p]`` (16
bits) belong to port ``p``, and lane ``j`` of port ``p`` carries antenna
``8p + j``. ``m_ant`` is arranged the same way.

``m_layer_tlast`` and every ``m_ant_tlast[p]`` are low while the matching
``tvalid`` is low.

2.4 Sideband fields
-------------------

The ``tuser`` fields of each stream are listed below.

.. list-table:: ``s_chan_tuser``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 7:0
     - ``slot``
     - slot number of the estimate
   * - 14:8
     - ``group``
     - group index, 0 to ``NUM_GROUP - 1``
   * - 15
     - ``neighbor``
     - 1 for a neighbor-cell row, 0 for an own-cell row
   * - 19:16
     - ``row``
     - neighbor index (0 to 7) or own user index (0 to 15)
   * - 25:20
     - ``row_exp``
     - signed row exponent
   * - 26
     - ``group_start``
     - 1 on the first beat of a group
   * - 31:27
     - reserved
     - zero

.. list-table:: ``s_layer_tuser``, ``s_ant_tuser[p]``, ``m_ant_tuser[p]``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 7:0
     - ``slot``
     - slot number of the symbol
   * - 8
     - ``symbol_start``
     - 1 on the first beat of a symbol
   * - 15:9
     - reserved
     - zero

``m_layer_tuser`` carries the same 16 bits in ``m_layer_tuser[15:0]``, and
``m_layer_tuser[16 + 8*i +: 8]`` carries the SINR estimate of lane ``i`` on
the ``tlast`` beat (section 7.5). On other beats these bits are zero.

2.5 Outputs in reset
--------------------

The outputs of both builds are listed below with their clock and their value
while a reset is asserted. The edges e2 and e3 are those of section 6. An
output marked as not reset has no defined value until it is first driven
with its valid signal, and it is meaningful only while that signal is high.

.. list-table:: Outputs in reset
   :header-rows: 1

   * - Outputs
     - Clock
     - Value in reset
   * - ``irq``
     - ``clk``
     - low while ``rst_n`` is asserted. ``s_axil_aresetn`` has no effect
   * - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``
     - ``s_axil_aclk``
     - low while ``s_axil_aresetn`` is asserted, and from the first
       ``s_axil_aclk`` edge after ``rst_n`` is asserted. They rise once both
       resets have been released and the bridge has synchronized (section 6)
   * - ``s_axil_bvalid``, ``s_axil_rvalid``
     - ``s_axil_aclk``
     - low while ``s_axil_aresetn`` is asserted. During a core reset alone
       they still answer accepted requests with SLVERR (section 6)
   * - ``s_axil_bresp``, ``s_axil_rresp``
     - ``s_axil_aclk``
     - OKAY while ``s_axil_aresetn`` is asserted
   * - ``s_axil_rdata``
     - ``s_axil_aclk``
     - not reset
   * - ``s_chan_tready``, ``s_layer_tready``, ``s_ant_tready``
     - ``clk``
     - low while ``rst_n`` is asserted and up to and including e2
   * - ``m_layer_tvalid``, ``m_ant_tvalid``
     - ``clk``
     - low while ``rst_n`` is asserted and up to and including e2
   * - ``m_layer_tlast``, ``m_ant_tlast``
     - ``clk``
     - low, as in every cycle in which the matching ``tvalid`` is low
   * - ``m_layer_tdata``, ``m_layer_tuser``, ``m_ant_tdata``, ``m_ant_tuser``
     - ``clk``
     - not reset
   * - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``,
       ``m_axi_bready``, ``m_axi_rready``
     - ``clk``
     - low while ``rst_n`` is asserted and up to and including e3
       (section 8.7)
   * - ``m_axi_wlast``
     - ``clk``
     - low, as in every cycle in which ``m_axi_wvalid`` is low
   * - every other ``m_axi`` output
     - ``clk``
     - not reset. The fixed values of section 8.1 hold while the matching
       valid is high

3. Register Map
===============

Registers are 32 bits wide at 4-byte aligned offsets, and address bits
[1:0] are ignored. Unused bits read as zero and are ignored on write. The
access types of the register tables are defined below.

.. list-table:: Access types
   :header-rows: 1

   * - Access
     - Read
     - Write
   * - RW
     - the stored value
     - updates the bytes whose strobe is set
   * - RO
     - the current value
     - ignored, answered OKAY
   * - W1C
     - the stored bits
     - clears every bit written as 1 in a byte whose strobe is set
   * - WO
     - zero, answered OKAY
     - acts on any write, whatever its strobes
   * - RC
     - the count, without clearing it
     - clears the counter, whatever its strobes

An access to an offset not listed is answered SLVERR, and a read returns
zero. All registers are reset by the core reset.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4956_0100
     - [31:16] block code 0x4956 (``IV``), [15:8] major version, [7:0]
       minor version. Release 1.0 reads 0x4956_0100
   * - 0x004
     - ``BUILD``
     - RO
     - preset
     - [7:0] ``NUM_ANT``, [15:8] ``NUM_LAYER``, [19:16] ``NUM_NULL``,
       [26:20] ``NUM_GROUP``, [30:28] ``NUM_COLUMN``, [31] weights-only build
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``: job dispatch runs
   * - 0x00C
     - ``STATUS``
     - RO
     - 0, weights-only build 0x0000_0020
     - [4:0] descriptor queue level, [5] queue full, [7:6] bank 0 state,
       [9:8] bank 1 state, [10] downlink bank valid, [11] downlink bank,
       [12] uplink bank valid, [13] uplink bank, [14] engine busy
   * - 0x010
     - ``GROUP_ACTIVE``
     - RW
     - 68
     - [6:0] active group count, 1 to ``NUM_GROUP``
   * - 0x014
     - ``RANK_THRESHOLD``
     - RW
     - 0x0100
     - [15:0] neighbor rank threshold, a power ratio with 16 fraction bits
       (Ivinghoe-MIMO Numerics Specification, section 13)
   * - 0x018
     - ``COLLAPSE_RATIO``
     - RW
     - 0x0100
     - [15:0] own-row collapse ratio, a power ratio with 16 fraction bits
       (Ivinghoe-MIMO Numerics Specification, section 14)
   * - 0x01C
     - ``PIVOT_FLOOR``
     - RW
     - 0x0000_0100
     - [31:0] Cholesky pivot floor
   * - 0x020
     - ``DL_POWER_LIMIT``
     - RW
     - 0x4000
     - [15:0] largest downlink antenna power
   * - 0x024
     - ``WATCHDOG``
     - RW
     - 0x00_4000
     - [23:0] symbol watchdog in cycles, 0 disables
   * - 0x028
     - ``SLOT_STATUS``
     - RO
     - 0
     - [7:0] bank 0 slot, [15:8] bank 1 slot, [23:16] downlink slot,
       [31:24] uplink slot
   * - 0x02C
     - ``SLOT_TIMEOUT``
     - RW
     - 0x005A_0000
     - [27:0] slot record timeout in core cycles, 0 disables (section 5.2).
       Stored without effect in the weights-only build
   * - 0x030
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [3:0] interrupt enables
   * - 0x034
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] error, [1] slot ready, [2] downlink swap, [3] uplink swap
   * - 0x040
     - ``ERR_STATUS``
     - W1C
     - 0
     - [13:1] sticky error bits, bit ``c`` for error code ``c``
       (section 9). Bit 0 reads zero
   * - 0x044
     - ``ERR_FIRST``
     - RO
     - 0
     - [3:0] code, [15:8] slot, [22:16] group, [31] valid
   * - 0x048
     - ``ERR_COUNT``
     - RC
     - 0
     - error events
   * - 0x04C
     - ``CNT_BASIS_SAT``
     - RC
     - 0
     - vector engine operations of the neighbor basis and the projection
       that saturated a lane (Ivinghoe-MIMO Numerics Specification,
       section 7.4)
   * - 0x050
     - ``CNT_LATE_JOB``
     - RC
     - 0
     - slots declared late
   * - 0x054
     - ``CNT_DESC_REJECT``
     - RC
     - 0
     - rejected descriptors
   * - 0x058
     - ``CNT_GROUP_MALFORMED``
     - RC
     - 0
     - channel groups muted or drained by the ingest checks
   * - 0x05C
     - ``CNT_RANK_DROP``
     - RC
     - 0
     - neighbor directions dropped by the rank threshold, added once per
       group when its basis is complete
   * - 0x060
     - ``CNT_LAYER_COLLAPSE``
     - RC
     - 0
     - set bits of ``side.collapsed`` of every written group, that is own
       layers flagged by the projection or zero on arrival
   * - 0x064
     - ``CNT_PIVOT_FLOOR``
     - RC
     - 0
     - Cholesky pivots replaced by the floor
   * - 0x068
     - ``CNT_SATURATION``
     - RC
     - 0
     - saturation events of every port and lane (section 7.9)
   * - 0x06C
     - ``CNT_SOLVE_SAT``
     - RC
     - 0
     - vector engine operations of the solve that saturated a lane
       (Ivinghoe-MIMO Numerics Specification, section 7.4)
   * - 0x070 to 0x07C, 0x0C0 to 0x0F8
     - ``PM_*``
     -
     -
     - power registers (section 7.10.3)
   * - 0x100 + 4p
     - ``SAT_ANT[p]``
     - RC
     - 0
     - saturated downlink subcarriers on antenna port ``p`` (p = 0 to 7,
       section 7.9)
   * - 0x140 + 4i
     - ``SAT_LANE[i]``
     - RC
     - 0
     - saturated uplink subcarriers on layer lane ``i`` (i = 0 to 15,
       section 7.9)
   * - 0x180 + 4i
     - ``SINR[i]``
     - RO
     - 0
     - [7:0] SINR estimate of lane ``i`` from the last uplink symbol,
       [8] valid
   * - 0x200 + 4w
     - ``DESC_DATA[w]``
     - RW
     - 0
     - word ``w`` of the staged descriptor (w = 0 to 15)
   * - 0x240
     - ``DESC_PUSH``
     - WO
     -
     - any write pushes the staged descriptor into the queue
   * - 0x244
     - ``DESC_LEVEL``
     - RO
     - 0
     - [4:0] descriptors waiting in the queue
   * - 0x260
     - ``CAL_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``: calibration enable of the next commit, [1]
       ``COMMIT``: a write of 1 commits the shadow table, reads zero
       (section 3.2)
   * - 0x264
     - ``CAL_STATUS``
     - RO
     - 0
     - [0] ``PENDING``, [15:8] ``COUNT``: count of the last commit taken,
       [23:16] ``DL_COUNT`` and [31:24] ``UL_COUNT``: commit count of the
       bank in force on the downlink and uplink stream
   * - 0x300 + 4a
     - ``CAL_COEF[a]``
     - RW
     - 0x0000_4000
     - calibration coefficient of antenna ``a`` (a = 0 to ``NUM_ANT`` - 1),
       [15:0] I and [31:16] Q, each signed with 14 fraction bits

Offsets 0x080 to 0x0BC hold the registers of the weights-only build
(section 8.2) and are answered SLVERR in the inline build. ``CAL_COEF[a]``
for ``a`` at or above ``NUM_ANT`` is answered SLVERR.

The values of ``BUILD`` are listed below. ``BUILD[30:28]`` reads
``NUM_COLUMN`` in the weights-only build too, although that build has no
apply array.

.. list-table:: ``BUILD`` values
   :header-rows: 1

   * - Preset
     - Inline build
     - Weights-only build
   * - ``CFG_FULL``
     - 0x6448_1040
     - 0xE448_1040
   * - ``CFG_LAYOUT``
     - 0x2448_0410
     - 0xA448_0410

The bank state fields of ``STATUS`` read 0 for free, 1 for writing and 2 for
complete (section 5). A bank slot field of ``SLOT_STATUS`` keeps the last slot
given to its bank and is meaningful only while the bank is not free. The
downlink and uplink slot fields hold the current slot of each stream, which
stays in place after its bank pointer becomes invalid or its record expires
(section 5.2) and reads zero until the first symbol of that stream after
reset. Every field of ``STATUS`` except bit 5, and every field of
``SLOT_STATUS``, is registered once on its way from the units, so
``STATUS[4:0]`` can trail ``DESC_LEVEL`` and ``STATUS[5]`` by one core cycle.

``RANK_THRESHOLD``, ``COLLAPSE_RATIO``, ``PIVOT_FLOOR`` and
``DL_POWER_LIMIT`` are read by the weight engine at the step that uses them.
They must be changed only while the engine is idle (``STATUS[14]`` clear),
because a group in progress may otherwise see either value. Their formats
are given in the Ivinghoe-MIMO Numerics Specification (sections 13, 14, 6.2
and 8).

RC registers are counters. They are 32 bits wide and saturate at
0xFFFF_FFFF. A counter adds the value that its unit reports in each core
cycle (for example ``CNT_PIVOT_FLOOR`` adds the pivot count of a finished
group). ``CNT_SATURATION`` adds the events of every ``SAT_ANT`` and
``SAT_LANE`` counter, so it equals their sum while none of them has been
cleared or has saturated. ``SAT_ANT[p]`` for a port at or above ``P`` stays
zero. Unit events reach the counters and the error log one core cycle after
the unit reports them, and ``CNT_SATURATION`` counts two cycles after
``SAT_ANT`` and ``SAT_LANE``. The ``SINR`` valid bit is set for every lane by the first
uplink estimate after reset. The interrupt output is
``|(IRQ_STATUS & IRQ_ENABLE)``, registered.

3.1 Simultaneous accesses
-------------------------

Where a register write meets a hardware update of the same field in one
cycle, the outcomes are as follows.

.. list-table:: Register write against hardware update
   :header-rows: 1

   * - Register
     - Outcome
   * - ``IRQ_STATUS``, ``ERR_STATUS``
     - a bit set by hardware in the same cycle as its write-one-to-clear
       stays set
   * - ``ERR_FIRST``
     - the record is re-armed when a write leaves ``ERR_STATUS`` at zero,
       not counting bits that hardware sets in that cycle. Re-arming clears
       the record to zero, and an error in that cycle is recorded as the new
       first error
   * - RC counters
     - the write clears, and an increment in the same cycle is counted, so
       the counter reads the increment
   * - ``DESC_PUSH``
     - the queue is judged full before a pop in the same cycle, so a push
       into a full queue is refused even if a descriptor leaves in that cycle

A push writes ``DESC_DATA`` as it stands. Staged words are kept after a push,
so software rewrites only the words that change.

3.2 Reciprocity calibration
---------------------------

In TDD the downlink channel of antenna ``a`` equals its uplink estimate
divided by a complex coefficient ``c_a``, up to a factor common to all
antennas. When calibration is enabled, the block multiplies every downlink
weight of antenna ``a`` by ``c_a`` before the layer and antenna power
normalization (Ivinghoe-MIMO Numerics Specification). Uplink weights are not
changed. With calibration disabled, every weight word, record and cycle
count is that of release 1.0.

Software writes the coefficients into the shadow table ``CAL_COEF`` and then
writes ``CAL_CTRL`` with ``COMMIT`` set. The value of ``ENABLE`` written in
that same access is the enable of the commit, and writing ``ENABLE`` without
``COMMIT`` takes effect only at the next commit. The write sets ``PENDING``.
The job sequencer takes the commit at its next bank assignment, and every
job of that bank is computed with the committed table and enable
(section 5.7, which also gives the counts of ``CAL_STATUS``). ``PENDING``
stays set after the take until the weight engine has copied the shadow
table, and software must wait for it to clear before it writes the table for
the next commit.

A coefficient ``I + jQ`` is accepted when ``I^2 + Q^2 <= 2^28``, that is
when its magnitude is at most 1.0. The test is applied to the word that
results after the byte strobes are merged into the stored value. For
example 0x0000_4000 (1.0), 0x0000_C000 (-1.0) and I = Q = 0x2D41 are
accepted, and 0x7FFF in either part is refused. A write to the window is answered two core cycles later than any
other access, because the magnitude is computed in a pipeline.

The outcome of a write to the calibration registers is listed below. Every
refused write is answered SLVERR, changes nothing and logs its error with
slot 0 (section 9).

.. list-table:: Calibration writes
   :header-rows: 1

   * - Write
     - ``PENDING``
     - Outcome
   * - ``CAL_COEF[a]``, magnitude at most 1.0
     - clear
     - the coefficient is stored
   * - ``CAL_COEF[a]``, magnitude above 1.0
     - clear
     - refused, ``CAL_RANGE`` with group ``a``
   * - ``CAL_CTRL``
     - clear
     - ``ENABLE`` is stored, and ``COMMIT`` = 1 in byte 0 sets ``PENDING``
   * - ``CAL_COEF[a]``
     - set
     - refused, ``CAL_PENDING`` with group ``a``
   * - ``CAL_CTRL``
     - set
     - refused, ``CAL_PENDING`` with group 0
   * - ``CAL_STATUS``
     - either
     - ignored, answered OKAY

The calibration registers can be read at any time, also while ``PENDING``
is set.

4. Descriptors
==============

A descriptor is one 512-bit word staged in ``DESC_DATA[0..15]`` and pushed by
a write to ``DESC_PUSH``. When the queue holds ``DESC_QUEUE_DEPTH`` (16)
descriptors, the push is answered SLVERR, the descriptor is dropped and error
``QUEUE_FULL`` is logged.

.. list-table:: Descriptor fields
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - 7:0
     - ``slot``
     - target slot number
   * - 0
     - 8
     - ``end_of_slot``
     - last descriptor of the slot
   * - 0
     - 22:16
     - ``first_group``
     - first group of the range
   * - 0
     - 30:24
     - ``last_group``
     - last group of the range, inclusive
   * - 1
     - 15:0
     - ``own_mask``
     - own users served as layers
   * - 1
     - 23:16
     - ``null_mask``
     - neighbor users to null
   * - 2
     - 31:0
     - ``dl_reg``
     - downlink regularization
   * - 3
     - 31:0
     - ``ul_noise``
     - uplink noise term
   * - 4, 5
     - 4 bits each
     - ``layer_map``
     - stream lane of own user ``u`` in bits ``4u+3:4u`` of words 4 and 5
   * - 6
     - 7:0
     - ``num_dl_symbols``
     - downlink symbols of the slot (end-of-slot descriptor only)
   * - 6
     - 15:8
     - ``num_ul_symbols``
     - uplink symbols of the slot (end-of-slot descriptor only)
   * - 8, 9
     - 63:0
     - ``dest_addr``
     - destination address, weights-only build

All other bits are reserved and ignored. The active layers of a group are the
set bits of ``own_mask`` in ascending order, so layer ``k`` is the ``k``-th
own user of the mask. ``dl_reg`` and ``ul_noise`` are unsigned with 16
fraction bits, in squared units of the channel estimates at ``row_exp = 0``
(Ivinghoe-MIMO Numerics Specification, section 4).

4.1 Acceptance
--------------

Descriptors are taken from the queue in order while ``CTRL.ENABLE`` is set. A
descriptor is rejected, counted in ``CNT_DESC_REJECT`` and logged as
``DESC_REJECT`` (with its slot and first group) when any of the following
holds.

* ``first_group > last_group``, or ``last_group >= NUM_GROUP``.
* ``own_mask`` is zero or has a bit at or above ``NUM_LAYER``.
* Two active own users map to the same stream lane.
* Its slot is older than the slot of the descriptor before it.
* Its slot is that of the descriptor before it, and that slot has been
  closed.
* Its slot is not the open slot but is still held by a writing or complete
  bank. In the weights-only build this check still applies after the slot of
  the last accepted descriptor has been forgotten (see below), because the
  two checks above then have no slot to compare with. In the inline build
  it applies then, and to a slot 64 to 127 slots after the last accepted
  one, only to a bank that a stream has started. A descriptor held by any
  other bank waits while that bank is dropped (see below).
* Its slot is the open slot and its ``first_group`` is not above the
  ``last_group`` of the previous descriptor of that slot.
* Its slot has already started on either stream, or either stream has begun
  a later slot.

The open slot is the slot of the last accepted descriptor, until it is
closed. A slot is closed by an accepted or rejected descriptor that carries
``end_of_slot``, or by an accepted descriptor for a later slot. A rejected
end-of-slot descriptor therefore still closes its slot, and its own range
stays unscheduled. The symbol counts of a slot are taken from its end-of-slot
descriptor, even a rejected one. A slot closed without one has unknown symbol
counts.

The descriptor before it and the previous descriptor of the open slot are both
the last accepted ones, so a rejected descriptor never moves the slot or group
order. The checks are made when a descriptor reaches the head of the queue,
and again in every cycle in which it waits there for a bank or for the
dispatch of the groups before it (section 5.1). A symbol decision (section
5.2) that is pending holds the head for that cycle, so the descriptor is
checked against the stream slots that the decision leaves. The start of a
pause (section 5.2) holds the head for its cycle. A rejected end-of-slot
descriptor closes the open slot only when it names that slot. Its symbol
counts still go to its slot wherever that slot is held with unknown counts (in
a bank, as a late slot or as the current slot of a stream). Otherwise it has
no effect beyond its error.

In the inline build, a descriptor that was in the queue, the head included,
at the start of a pause (section 5.2) is discarded when it reaches the head
of the queue, whether or not ``CTRL.ENABLE`` is set, and without the checks
above. It is neither accepted nor rejected. It closes no slot, its symbol
counts go nowhere, no error is logged and no counter counts it. Its slot is
named to the ingest as an abandoned slot (section 5.4), so that channel
estimates sent for it are drained. The descriptors pushed after the start of
the pause are taken as usual once the discarded ones have left.

The slot of the last accepted descriptor is forgotten when it leaves the slot
record window, when the slot records expire (section 5.2), whether or not
that slot is open, and in the weights-only build also as section 8.6 states.
The next descriptor is then not compared with it. An open slot stays open
when it is forgotten, unless the start of a pause closes it (section 5.2),
and an accepted descriptor of any other slot closes it. In the inline build
a further descriptor of the open slot continues it only when its
``first_group`` is above the ``last_group`` of the previous descriptor of
that slot. Otherwise it begins a new slot of the same number,
as a descriptor of any other slot does.

In the inline build, a descriptor that begins a new slot while no last
accepted slot is remembered, or whose slot lies 64 to 127 slots after the
last accepted slot, drops every writing or complete bank that no stream has
started, except a bank of one of the 63 slots before its own. Such a bank
was accepted before the descriptor, so unless software posted its slot just
ahead of the streams, its number dates from before a jump back of the
streams, or its slot was posted during a pause and never carried (section
5.2). The banks posted before a pause are already dropped at its start.
Software posts slots in order with a short lead, so a step of 64 or more
slots follows a pause even when a descriptor accepted during the pause is
still remembered. A bank of the descriptor's own slot number is dropped as
well, and the descriptor waits at the head of the queue until that bank is
free. A dropped writing bank is abandoned as in
section 5.3, and a dropped complete bank is released at once. No error is
logged and no counter counts a drop. A dropped slot is forgotten with its
symbol counts, so a stream that begins it afterwards declares it late with
unknown counts (section 5.2). The drop is made in every cycle in which the
descriptor passes the checks at the head of the queue, including the cycles
in which it waits for a bank or for the dispatch of the groups before it, so
the bank that it frees can be the one that it takes. A bank that is already
free in the cycle of the drop is taken first, in that cycle, unless the
descriptor waits there for a dropped bank of its own slot number or for the
dispatch of the groups before it. A descriptor that waits is given the bank
that section 5.1 chooses in the cycle in which it is accepted, bank 0 if the
dropped bank is free by then as well.

While ``CTRL.ENABLE`` is clear the queue still takes pushes, and the groups of
a descriptor that has already left the queue are still dispatched.

4.2 Calibration commits
-----------------------

A descriptor carries no calibration field. A calibration commit written to
``CAL_CTRL`` (section 3) is taken by the first accepted descriptor that is
given a bank (section 5.1), and every group of that descriptor and of the
later descriptors of its slot is computed with the table and enable of that
commit. A commit written while the open slot is being written therefore
waits for the first descriptor of a later slot, however many descriptors of
the open slot follow. Section 5.7 gives the binding of each bank.

5. Slots and Banks
==================

The weight store holds two banks. Each bank has a slot number and a state:
free, writing or complete. The downlink stream and the uplink stream each keep
their own current slot and bank pointer, because in TDD operation the downlink
of slot n+1 is sent ahead of its air time while the uplink of slot n is still
arriving.

5.1 Writing a bank
------------------

A descriptor for a slot that has no bank waits at the head of the queue until
a bank is free. The bank that it is given is then cleared, takes the slot
number and becomes writing. Every group of an accepted descriptor is then
computed and written into it, in order. A group that no accepted descriptor of
the slot names stays unscheduled. The bank becomes complete when its slot is
closed and every group dispatched for it has been written. ``IRQ_STATUS[1]``
is then set.

Groups are dispatched one per cycle in queue order, and a muted group counts
as written. A descriptor is accepted no earlier than the cycle in which the
last group of the accepted descriptor before it is dispatched, or the cycle
after an abandon withdraws the rest of those groups (section 5.3). A
descriptor for a later slot that passes the checks closes the open slot as
soon as it reaches the head of the queue, even while it waits for a bank. The
bank of the open slot can then complete in the meantime. When both banks are
free, bank 0 is taken. The bank is chosen by the states of the banks at the
start of the cycle in which the descriptor is accepted, so a bank released or
abandoned in that cycle, a dropped one included, can be taken only from the
next cycle. A released or abandoned bank keeps its contents until it is handed
to the next slot, which clears it.

5.2 Symbols and the swap
------------------------

A symbol starts with the ``symbol_start`` beat, and its slot number is read
from that beat. When a stream starts a symbol, the sequencer decides which bank
serves it. The decision is made when the apply array takes the first group of
the symbol, once all of its subcarriers are buffered (section 7.6), and not
at the ``symbol_start`` beat. A bank that becomes complete while that group
is still arriving therefore serves the symbol. The decisions of the two
streams are made one at a time, in the order in which the array takes their
first groups (section 7.7).

1. A slot later than the stream's current slot begins a new slot on that
   stream. If a complete bank holds that slot, the stream switches to it
   (``IRQ_STATUS[2]`` or ``[3]``). This is the atomic swap. A slot 64 to 128
   slots older than the current one lies outside the slot record window and
   begins a new slot in the same way. A stream has no current slot after
   reset (section 6) or after the slot records expire, so its first symbol
   then begins a new slot whatever its number, 0 included.
2. If no complete bank holds it, the slot is late. It is declared late once,
   for both directions, ``LATE_JOB`` is logged and ``CNT_LATE_JOB`` counts
   it. Both streams are then served for the whole of that slot from one
   fallback bank, the bank of the latest complete slot that either stream has
   started. Without such a bank, the slot's symbols leave as zeros.
3. A bank that was being written for the late slot is abandoned. Its pending
   jobs are dropped, its channel estimates are drained by the ingest, its
   queued descriptors are rejected as usual (section 4.1), and the bank is
   free from the next cycle (section 5.1).
4. A symbol of the stream's current slot is served from the same bank. A
   symbol beyond the declared symbol count of that slot leaves as zeros and
   ``SYMBOL_COUNT`` is logged.
5. A symbol of a slot 1 to 63 slots older than the stream's current slot
   leaves as zeros and ``STALE_SLOT`` is logged.

Every subcarrier of a symbol is therefore computed with the weights of one
bank, or is zero.

The fallback bank is chosen when the slot is declared late, and the other
stream uses the same bank when it reaches that slot. If that bank has been
released by then, the symbols of the other stream leave as zeros. The declared
counts of a late slot are those of its end-of-slot descriptor, whether that
descriptor was taken before the declaration or is rejected after it. Queued
descriptors of a late slot are rejected when they reach the head of the queue
(section 4.1), so each is logged as ``DESC_REJECT``. The channel estimates of
every late slot are drained without an error, whether or not a bank was being
written for it. Up to two late slots that the other stream has yet to reach
are remembered. When a third is declared, the oldest is forgotten, and a
stream that reaches it afterwards declares it late again. A slot that is
declared late anew after it was forgotten has unknown counts, except on a
stream that finished it on a declared count of zero.

Rule 4 also applies to the first symbol of a slot. A stream whose declared
count for a slot is zero still switches to the bank of that slot, and every
symbol of that slot on that stream leaves as zeros with ``SYMBOL_COUNT``
logged. This holds even after the bank of that slot has been released. Each
stream remembers the last slot whose bank was released while the stream's
declared count for it was zero and the stream had not started it, and keeps
the later slot when two such releases meet out of slot order. A symbol that
begins that slot or an older one on that stream, while no complete bank holds
its slot and no remembered late slot matches it, is declared late as in
rule 2. Every symbol of that slot on that stream then leaves as zeros with
``SYMBOL_COUNT`` logged, because the stream has already passed it. This
applies to an older slot whatever its own declared count was, and it takes
precedence over the fallback bank of a forgotten late slot. A stream that
joins a remembered late slot, and that remembered that slot or a later one in
this way when the slot was declared late, has passed it as well. It also
leaves every symbol of the slot as zeros with ``SYMBOL_COUNT`` logged,
whatever fallback bank the late slot has. A slot that the stream comes to
remember after the declaration does not count, because the stream can still
be behind the late slot, as the uplink of a slot is while the downlink
finishes the next one.

Slot numbers are compared serially modulo 256. Slot ``s`` is later than slot
``n`` when ``(s - n) mod 256`` lies between 1 and 127, and older at every
other nonzero distance, 128 included. The comparison is only meaningful for
slots less than 128 apart, so the sequencer keeps a slot record only while
its slot lies in a window from 63 slots before to 64 slots after the newest
slot that either stream has begun. Slot ``s`` lies inside the window of the
newest slot ``n`` when ``(n - s) mod 256`` is at most 63 or at least 192.
The newest slot is set by the first symbol after reset or after an expiry
(see below). It then moves to a later slot when a symbol begins one, and back
to the slot of a symbol that begins a new slot 64 to 128 slots older than its
stream's current slot (rule 1). In that case the record of the other stream
and every remembered late slot are also dropped if they are later than the
new newest slot. The fallback bank of such a late slot may already have been
released, so a stream that reaches the slot again declares it late anew
(rule 2). Until that first symbol there is no newest slot and no record
leaves the window. The records
concerned are the following.

* The current slot and bank pointer of each stream.
* The slot of the last accepted descriptor.
* The remembered late slots and their fallback banks.
* The latest complete slot that either stream has started (the fallback).
* The last slot that each stream finished on a declared count of zero.

A record is dropped in the cycle in which a stream begins a slot that leaves
the record outside the window, and that symbol is already decided without
it. For example, a stream that begins slot 73 drops the records of slot 9
and of slot 138, and keeps those of slots 10 and 137. When the record of a
stream is dropped, the next symbol of that stream begins a new slot. When the
fallback is dropped, a slot declared late afterwards has no fallback bank and
its symbols leave as zeros. A complete bank whose slot lies outside the window
is no longer held for a stream that has not reached it (section 5.3).

The slot records also expire when both streams pause. The sequencer counts
the core cycles since the last symbol decision of either stream, or since the
core reset. When the count is at least a nonzero ``SLOT_TIMEOUT`` in a cycle
without a decision, every record of the list above is dropped as by a core
reset, unless a descriptor is accepted in that cycle. There is then no
newest slot until the next symbol decision, so the next symbol of each
stream begins a new slot whatever its number (rule 1), and the next
descriptor is compared with no earlier slot (section 4.1). The
count then starts again, and a further expiry forgets only the slot of a
descriptor accepted since. A decision made at most ``SLOT_TIMEOUT`` cycles
after the one before therefore finds the records in place, and a later one
finds none. No error is logged and no counter counts an expiry. With
``SLOT_TIMEOUT`` at 0 the records never expire, and the window rules above
apply alone.

The first expiry after a symbol decision is the start of a pause. No
descriptor is taken from the queue in its cycle. Slot numbers cannot tell a
pause of 256 + k slots from one of k, so the start of a pause also ends
everything that software posted before it and that no stream has started.

* Every writing or complete bank that no stream has started is dropped, as
  by a descriptor compared with no earlier slot (section 4.1): a writing one
  is abandoned (section 5.3) and a complete one is released at once.
* The open slot is closed.
* Every descriptor in the queue is discarded when it reaches the head of the
  queue, and its slot is named to the ingest (section 4.1).

A slot posted before the start of a pause is therefore never served after
it, whether it had a bank, was open or was still queued. An expiry with no
symbol decision since the one before, or since the core reset, ends nothing,
so slots posted during a pause, or after the core reset before the streams
first start, wait for the streams. After such an expiry a descriptor that
continues the open slot is added to it, and one that begins a new slot
closes it and drops the banks that no stream has started, other than those
of the 63 slots before its own (section 4.1).

An expiry changes no bank that a stream has started. A complete bank whose
slot a stream has started is then held only while a symbol served from it is
in flight (section 5.3), and no stream swaps to it in the meantime, so a
stream that begins its slot again declares the slot late (rule 2). A bank
released because of an expiry, or dropped (section 4.1 and the start of a
pause), leaves no memory of a slot finished on a declared count of zero. After an expiry that does not start a
pause, a writing or complete bank of a slot that no stream has started keeps
its slot and state, and a stream that begins that slot swaps to it as usual,
unless a descriptor of an earlier slot drops it first (section 4.1).

``SLOT_TIMEOUT`` must exceed the longest gap between symbol decisions in
operation, because a running stream would otherwise lose its records and the
slots posted ahead of it. It must also be below 63 slot periods less the
descriptor lead, so that a pause of 64 or more slots has expired before the
first descriptor after it arrives, and at least the descriptor lead, so that
the first slot after a pause of more than twice ``SLOT_TIMEOUT`` is posted
after the start of that pause. A slot posted after the start of a pause, and
every later slot, is then served from its own bank, however long the pause
was and whether or not the last slot before it was left open. The reset
value of 5,898,240 cycles is 32 slot periods of 184,320 cycles (0.5 ms at
368.64 MHz).

5.3 Releasing a bank
--------------------

A stream is finished with a slot when it has completed the declared number
of symbols of that slot, or when it has started a symbol of a later slot. A
declared count of zero finishes the slot as soon as it is known. A bank is
free again once both of the following hold.

* Each stream is finished with the bank's slot, or the slot lies outside the
  slot record window, or a stream had started the slot when the slot records
  last expired (section 5.2).
* No stream is serving a late slot from this bank and not yet finished with
  that late slot.

A symbol counts as completed when its last subcarrier has left the apply
array. The bank of a late slot is therefore held until both streams have
finished the late slot, and a stream that never carries a symbol of a slot
does not hold that slot's bank once its declared count of zero is known.

A bank is also held in the following two cases.

* It holds the latest complete slot that either stream has started. It is
  held until a stream switches to a later slot, until that slot leaves the
  slot record window, or until the slot records expire (section 5.2). A late
  slot therefore finds its fallback bank unless the fallback has left the
  window or expired.
* A symbol served from it has started and has not yet completed.

A bank that is still being written is never released. A bank dropped by a
descriptor that is compared with no earlier slot (section 4.1), or at the
start of a pause (section 5.2), is freed whatever holds it would otherwise
have: a complete one is released at once, and a writing one is abandoned as
below. When a bank is
released, a stream pointer that still names it becomes invalid. That stream
has already completed its declared count for the slot, and further symbols of
the slot leave as zeros in any case.

A bank that is still being written for a slot ``s`` is abandoned instead
once both streams have passed ``s``, that is, each stream holds a current
slot later than ``s`` (section 5.2). Neither stream has then started ``s``,
and no symbol of ``s`` can be served any more. The abandonment takes effect
as follows.

* It is made in the first cycle, from one cycle after the symbol decision
  that lets the second stream pass ``s`` or after the drop of the bank, in
  which no slot is declared late, no accepted descriptor starts its dispatch
  and no descriptor is discarded (section 4.1). When both banks qualify
  together, bank 0 goes first and bank 1 follows in the next such cycle.
* The jobs of ``s`` still to be dispatched are dropped, its channel estimates
  are drained by the ingest without an error (section 5.4), and ``s`` is
  closed if it is the open slot.
* The bank becomes free in the next cycle (section 5.1). ``IRQ_STATUS[1]``
  is never set for ``s``.
* No error is logged and no counter counts it, because the slot was skipped
  by the streams and not delayed by the block. Queued descriptors of ``s``
  are rejected as usual (section 4.1).

A slot that either stream has started is never abandoned this way. If its
bank is still being written when it starts, the slot is late (section 5.2).

5.4 Channel estimates
---------------------

Every dispatched group expects one channel group on ``s_chan`` with the same
slot and group numbers. A group is a run of beats from a ``group_start`` beat
to ``tlast``. It holds the neighbor rows selected by ``null_mask`` in
ascending order, then the own rows selected by ``own_mask`` in ascending
order, and each row takes ``NUM_ANT / 16`` consecutive beats with equal
``tuser``. Beat ``q`` of a row carries antennas ``16q`` to ``16q + 15``, with
antenna ``16q + i`` on lane ``i``. Each arriving group is compared with the
next expected group.

* Equal slot and group, and well formed: the group is accepted.
* Equal, but malformed (a row missing, extra, repeated or out of order, a
  beat count that is not a whole number of rows, ``tlast`` missing before the
  next ``group_start``, or ``tuser`` changing inside a row): the group is
  discarded up to its end, the expected group is written as muted,
  ``GROUP_MALFORMED`` is logged and ``CNT_GROUP_MALFORMED`` counts it.
* Later than the expected group: the expected groups before it are written
  as muted, each logged as ``GROUP_ORDER`` and counted, until the expected
  group matches the arrival, which is then taken as above.
* Earlier than the expected group, including a group of an older slot with
  no dispatched group: the group is drained without advancing the job,
  ``GROUP_ORDER`` is logged and counted. A group of a later slot counts as
  later than the expected group even when no group of its slot has been
  dispatched yet.
* Of a remembered abandoned slot (see below): the group is drained
  silently. A discarded descriptor (section 4.1) names its slot as an
  abandon does.

A slot is later than another by serial comparison modulo 256. A group arriving
while no group is expected waits until one is. One lost or merged group
therefore mutes only the groups that were lost.

The ingest remembers the last four distinct slots named by an abandon, and a
group of any of them is drained silently, whether or not a group is
expected.
A slot that is named again moves to the newest place, so the slot that a new
name pushes out is the one named longest ago. A remembered slot is forgotten
once it is 64 or more slots behind the newest slot of the ingest, or later
than it, as with the slot records of the sequencer (section 5.2). A slot
number that comes round again after the wrap is therefore taken as a new
slot. A group of a forgotten slot is compared with the expected group like
any other.

The newest slot is that of the first task, ``group_start`` beat or abandon
after reset or after an expiry of the slot records. It then moves to the
slot of each event listed below.

.. list-table:: Events that move the newest slot of the ingest
   :header-rows: 1

   * - Event
     - Condition
   * - task handed over
     - its slot is later than the newest slot, or the task is an order start
   * - ``group_start`` beat taken
     - its slot is later than the newest slot
   * - abandon
     - its slot is not 0 to 63 slots behind the newest slot

The first task of a descriptor that the sequencer accepted without a last
accepted slot to compare it with (section 4.1) is marked as an order start.
Its slot becomes the newest slot, however far it lies from the one before,
because the two are not ordered. An abandon 64 or more slots behind the
newest slot restarts the order in the same way, because after a pause or a
jump back of a stream (section 5.2) the sequencer can declare a slot late at
any distance from the slots before. The remembered slots ahead of it are then
forgotten.

An abandon drops every task of its slot that the ingest holds at that time.
These are the tasks still queued, the task whose group is being received and
a task handed over in the same cycle. The sequencer drops the pending jobs of
the slot at the same time. A descriptor of the slot can be accepted anew
once the sequencer holds no record that starts the slot: no stream has
started the slot or a later one (section 5.2), and a dropped bank leaves no
record at all. The ingest forgets a remembered slot in the following two
cases, from the cycle after the event on.

* A descriptor of the slot is pushed while neither stream has started that
  slot or a later one. Software sends the estimates of a descriptor after its
  push, so they are matched with the slot's tasks and computed (section 5.1),
  whether the descriptor waits in the queue, or at its head for a bank or for
  the dispatch of the groups before it, or is accepted at once. Estimates of
  the slot that arrive before the push are still drained. A slot that a stream
  starts after the push is declared late and named again (section 5.2), and an
  abandon and a push of the same slot in the same cycle leave it remembered. A
  push refused with ``QUEUE_FULL`` forgets nothing.
* The sequencer gives the slot a bank. This follows a drop of a bank of the
  same slot number by the descriptor itself (section 4.1), and it is no
  later than the first task of the descriptor can be handed over.

A group of the slot whose ``group_start`` beat is taken from then on is
matched with the slot's tasks like any other. After an expiry the slot is
already forgotten (see below), so the estimates of a slot declared late
before a pause and posted again after it are computed even when they arrive
before its descriptor is pushed.

The ingest has no timer of its own. When the slot records of the sequencer
expire (section 5.2), the ingest forgets every remembered slot and its
newest slot, as a core reset does, because the sequencer has dropped its
records of those slots. The slots that the start of a pause abandons or
discards are named after its expiry, so they are remembered until the next
expiry: estimates sent for them before the pause are drained, and a pause
of more than twice ``SLOT_TIMEOUT`` forgets them before it ends. The names
follow the expiry within about two cycles per queued descriptor. A
descriptor pushed in that time for a slot that one of them names is
forgotten at its push and named again after it, so it stays remembered
until the sequencer gives it a bank.

After a pause or a jump back, each slot that the sequencer declares late is
remembered whatever its distance from the newest slot, so the estimates of a
late slot are drained without an error while it is among the last four
distinct slots named (section 5.2). A slot that the
sequencer no longer holds but the ingest still remembers is forgotten by the
rules above.

A task dropped by an abandon still passes on two marks that it may carry.
The calibration take (section 5.7) and the order start of a dropped task move
to the next task that the ingest takes from its queue, and the group of that
task carries them to the engine, whether it is computed or muted. This holds
for every task that an abandon drops. The marks wait in the ingest until a
task arrives. The take is therefore never lost, and the engine copies the
shadow table with the next group it is handed.

Beats that arrive outside a group, after ``tlast`` and before the next
``group_start``, are dropped without an error. A ``group_start`` inside a
group ends that group as malformed, and the beat opens the next group. A
group that was completed or muted before its slot is abandoned still reaches
the engine, and the weight store drops its writes because the bank has
changed hands.

A group that is still being received when its slot is abandoned is drained
silently from that point on, up to its ``tlast`` or up to the next
``group_start``, whichever comes first. It is neither written nor muted, and
no error is logged for it, even when its ``tlast`` is missing. A
``group_start`` beat that ends such a drain opens the next group.

A muted group is marked in the bank with zero weights, and its subcarriers
leave as zeros.

5.5 Exponent normalization
--------------------------

The own rows of a group are normalized as one block. Every own row is aligned
to the largest ``row_exp`` of the block, and the block is then shifted so that
its largest component magnitude lies in [2^14, 2^15). The exponent of the
block is the group exponent that is kept with the weights. Each neighbor row
is normalized on its own, with a shift that brings its largest component
magnitude into [2^13, 2^14]. The neighbor shifts are used only inside the
ingest, because neither the span of the neighbor basis nor its rank test
depends on the scale of a neighbor row (Numerics Specification, section 13).
A weak neighbor row therefore keeps its full precision beside a strong one,
and neighbor rows far below or far above the own rows do as well. The exact
arithmetic is given in section 5.6.

5.6 Normalization arithmetic
----------------------------

A component of a row beat is a 16-bit signed mantissa ``m``, and with the
``row_exp`` of its row (``e``) it stands for ``m x 2^e``. The ingest stores
the mantissas as they arrive and normalizes them when the weight engine reads
the row, so the group exponent and the shift of every neighbor row are fixed
before the group is handed over. The rules are the following.

1. A component of -32768 is replaced by -32767 on arrival.
2. Every nonzero component has the key ``floor(log2 |m|) + e``. The group
   exponent is ``G = K - 14``, where ``K`` is the largest key of the own rows.
   When every own component is zero, ``G`` is the largest ``row_exp`` of the
   own rows, and a group without own rows has ``G = 0``.
3. Neighbor row ``j`` has the exponent ``GN_j = KN_j - 13``, where ``KN_j``
   is the largest key of that row alone. With ``M_j`` the largest component
   magnitude of the row (real and imaginary parts of every antenna, after
   rule 1), ``KN_j = e_j + bitlen(M_j) - 1``, where ``bitlen(M)`` is the
   number of bits of ``M``. An all-zero neighbor row has ``GN_j = e_j``.
4. With ``s = e - G`` for an own row and ``s = e_j - GN_j`` for neighbor row
   ``j``, a component is read as ``n = m x 2^s`` when ``s`` is zero or
   positive, and as ``n = floor((m + 2^(-s-1)) / 2^(-s))`` when ``s`` is
   negative (rounding half up).

Every component of a row carries the same ``row_exp``, so the shift of
neighbor row ``j`` is ``s_j = 14 - bitlen(M_j)`` whatever its ``row_exp``,
and 0 for an all-zero row. It lies between -1 and 13, and a neighbor row is
rounded only when ``M_j`` is 2^14 or more. ``GN_j`` is not passed on.

The true value of a normalized own component is ``n x 2^G``, and ``G`` is
carried in ``group_exp`` of the group. The alignment to the largest
``row_exp`` and the shift of the block are applied as one shift, so a
component is rounded at most once. The component that sets ``K`` is shifted
exactly and lands in [2^14, 2^15), and every other own magnitude stays below
2^15. The largest component of a nonzero neighbor row lands in [2^13, 2^14].
The value 2^14 is reached only by a component of 32767, which rounds up when
it is halved, and no other component of the row is larger. No result
saturates. ``G`` lies between -46 and 31. A muted group carries ``group_exp``
zero.

The example below lists selected components of one group with five rows.
All other components of the group are zero.

.. list-table:: Normalization example, ``G = 0``
   :header-rows: 1

   * - Row
     - ``row_exp``
     - ``m``
     - ``s``
     - ``n``
   * - neighbor 0
     - -3
     - 1000, 1004, -1004, -1005
     - 4
     - 16000, 16064, -16064, -16080
   * - neighbor 2
     - -3
     - 1, -1
     - 13
     - 8192, -8192
   * - neighbor 5
     - 7
     - 32767, -32768, 3
     - -1
     - 16384, -16383, 2
   * - own 0
     - 2
     - 300, -301
     - 2
     - 1200, -1204
   * - own 2
     - 0
     - -32768, 5
     - 0
     - -32767, 5

The largest own key is 14, from own row 2 (``|m| = 32767`` at exponent 0), so
``G = 0`` and own row 0 is shifted up by 2. Each neighbor row takes its own
shift. Neighbor 0 has ``M_0 = 1005`` and is shifted up by 4, neighbor 2 has
``M_2 = 1`` and is shifted up by 13, and neighbor 5 has ``M_5 = 32767`` and is
halved with rounding. A block exponent shared by the three neighbor rows would
leave neighbor 2 as zero.

5.7 Calibration binding
-----------------------

The sequencer keeps a commit count, a calibration row and an active
calibration enable. A commit that has been written and not yet taken (section
3) is taken in the cycle in which a bank is assigned to a slot, and the first
task dispatched into that bank carries the take. At the take the count is
incremented modulo 256, the row is inverted and the active enable becomes the
``ENABLE`` value written with the commit. Every bank assignment takes a
pending commit, whichever bank and slot number it is. This includes a bank
handed on in the cycle after its slot was abandoned (sections 5.2 and 5.3) and
a slot number that comes back after the wrap or after the last accepted slot
has been forgotten (section 4.1), because slot numbers are not compared.

Each bank records the row, enable and count in force once its assignment has
been made, and a bank that takes no commit records those of the last commit
taken. Every task dispatched into the bank carries this binding, so every
group of one bank is computed with one table. The engine computes a group with
the calibration row and enable that its task names, and a task that carries
the take makes the engine copy the shadow table into that row first
(Ivinghoe-MIMO Numerics Specification, section 15). The binding fields of a
task are listed below.

.. list-table:: Calibration binding of a task (``cal``)
   :header-rows: 1

   * - Field
     - Width
     - Value
   * - ``take``
     - 1
     - 1 on the first task into a bank that took a commit, 0 on every other
       task
   * - ``row``
     - 1
     - calibration row of the bank, ``ROW_CAL + row`` in the row file
   * - ``enable``
     - 1
     - active calibration enable of the bank
   * - ``count``
     - 8
     - commit count of the bank

A take is carried to the engine even when its task is never computed. A task
withdrawn before its dispatch because its slot was abandoned (sections 5.2
and 5.3) passes the take on to the first task of the next bank assignment,
and a task that the ingest drops passes it on as section 5.4 states. The
next bank then keeps its own binding, which is the one of that take, because
no commit can be written while one is pending. ``CAL_STATUS.PENDING`` stays
set until the copy has been made.

The sequencer reports the binding to the register file in the fields listed
below, which ``CAL_STATUS`` shows (section 3).

.. list-table:: Calibration status of the sequencer
   :header-rows: 1

   * - Field
     - Value
   * - ``cal_take``
     - one-cycle pulse in the cycle after a take, which clears the commit in
       the register file
   * - ``cal_count``
     - count of the last commit taken (``CAL_STATUS.COUNT``)
   * - ``dl_cal_count``
     - count recorded by the bank in force on the downlink stream, 0 while
       ``STATUS.DL_BANK_VALID`` is clear (``CAL_STATUS.DL_COUNT``)
   * - ``ul_cal_count``
     - count recorded by the bank in force on the uplink stream, 0 while
       ``STATUS.UL_BANK_VALID`` is clear (``CAL_STATUS.UL_COUNT``)

A stream count changes only when the bank in force on that stream changes.
This happens at the first symbol of a slot (section 5.2), when the bank is
released (section 5.3) and when the stream record leaves the slot record
window. A late slot is served from its fallback bank, so the stream counts
show the count that the fallback bank was written with for the whole of the
late slot. A commit taken by the bank of a late slot is counted in
``cal_count`` but reaches a stream only with a later bank. In the
weights-only build no stream has a bank in force, so both stream counts read
0, and every group record carries the binding of its bank instead (section
8.4).

A core reset clears the count, the row and the active enable, so the first
bank after it records count 0, row 0 and enable 0 unless it takes a commit. A
bus reset alone leaves them unchanged.

6. Resets
=========

Each reset input is asserted asynchronously at its synchronizers, which hold
the reset inside the block until its release has passed them. A pulse of any
length that meets the minimum reset pulse width of the library flops is
therefore a complete reset. A core reset shorter than one ``s_axil_aclk``
period is still seen by the bus half, because the bridge synchronizer on
``s_axil_aclk`` is asserted by either reset input. In the same way a bus
reset of any length is held by a bridge synchronizer on ``clk``.

The core reset ``rst_n`` clears every register and unit on ``clk``.
In-flight subcarriers and estimates are dropped. Both banks become free, both
stream pointers become invalid, the descriptor queue is emptied and every
register returns to its reset value.

The core reset returns every calibration coefficient to 1.0 (0x0000_4000),
clears ``ENABLE`` and ``PENDING`` and drops a commit that has not been copied.
The commit count returns to 0, so ``COUNT``, ``DL_COUNT`` and ``UL_COUNT``
read 0, and calibration stays disabled until the next commit is taken.

The release of ``rst_n`` passes a two-flop synchronizer. The ``clk`` edges
are counted from the first one at which the synchronizer samples ``rst_n``
high (e1). The core leaves reset at e2, and its registers take their first
update at e3. Up to and including e2, every stream port holds ``tready`` low
and ``m_layer``, ``m_ant`` hold ``tvalid`` low, so no stream transfer
completes before e3. The first transfer on the ``m_axi`` port of the
weights-only build is at e4 at the earliest (section 8.7).

After a core reset, the apply array ignores beats until the next
``symbol_start`` on each stream, and every symbol leaves as zeros until a bank
has been swapped in. The ingest discards beats until the next ``group_start``.

The bus reset ``s_axil_aresetn`` clears only the bus half of the register
bridge. While it is asserted the register port accepts nothing. The core
half sees the bus reset synchronously to ``clk`` and takes no request after
the third ``clk`` edge that follows the assertion. A request that the core
has taken completes there, its effect on the register takes place, and its
response is discarded. A request that the core has not taken by then never
reaches the registers. The core keeps running. A bus reset alone changes
neither the calibration table nor any calibration field, and a pending commit
stays pending.

While the core is in reset, the bus half holds ``awready``, ``wready`` and
``arready`` low. A request that the bus half accepted and has not yet
answered when it sees the core reset is answered SLVERR (a read returns
zero), and a response that the core produces for it afterwards is discarded.
Every accepted request is therefore answered exactly once.

The bus half sees a core reset at the first ``s_axil_aclk`` edge after it is
asserted, because it registers the synchronized reset state. A request
accepted at that edge is answered SLVERR. A response that the core produced
before its reset and that arrives at that same edge is answered OKAY, and its
effect is cleared by the reset like any other register content. A write of
which only the address or only the data had been accepted when the bus half
saw the core reset is answered SLVERR once its other half has been accepted,
and it never reaches the core.

After either reset ends, the two halves of the bridge synchronize again
before the register port accepts a request. The ready signals rise at most
12 ``clk`` cycles plus 4 ``s_axil_aclk`` cycles after the reset input
(``rst_n`` or ``s_axil_aresetn``) is released. A request presented earlier
waits for its ready.

The bridge hands the core one access at a time. Every access, read or write,
is answered SLVERR when the register file reports an error, and a read with
SLVERR returns zero. When a read and a write are waiting together, the one of
the other kind than the last forwarded access goes first. Software that
needs an order between a read and a write must wait for the first response.

7. Apply Array
==============

The apply array holds 64 antenna rows by 6 layer columns of complex
multipliers (``NUM_ANT`` by ``NUM_COLUMN``, 16 by 2 at the layout preset). A
subcarrier of a group with ``K`` active layers takes ``ceil(K / NUM_COLUMN)``
passes, one per cycle, and pass ``p`` uses layers ``NUM_COLUMN p`` to
``NUM_COLUMN p + NUM_COLUMN - 1``. Cell ``(a, c)`` in pass ``p`` therefore
works on layer ``k = NUM_COLUMN p + c``. Each cell holds the weights of the
current group for every pass and a shadow copy that is loaded with the next
group while the current one runs.

Each stream first passes a framing stage (section 7.4) and a buffer of two
groups. A group enters the array only when all 48 of its subcarriers are
buffered, and then runs without gaps, so the array alternates between the
two streams group by group (section 7.7). Results leave through output
buffers of 16 beats on every output port. Output room is reserved when a
subcarrier enters the array, so the pipeline never stalls. The latency from
input to output is not fixed.

7.1 Downlink
------------

Each ``s_layer`` beat leaves as exactly one beat on every ``m_ant`` port, in
order. The active layers of a group are the set bits of ``own_mask`` in its
side entry, and layer ``k`` belongs to the ``k``-th own user ``u_k``. Its
sample is taken from stream lane ``lane(k) = layer_map[u_k]``. Antenna ``a``
of a subcarrier in group ``g`` is

``y[a] = sat16(round(S[a] 2^(e_dl[g] - 11)))`` with
``S[a] = sum_k w[g][a][k] x[lane(k)]``

where ``w`` are the 12-bit downlink weight mantissas, ``x`` the 16-bit layer
samples and ``e_dl`` the signed ``dl_exp`` of the side entry. The sum ``S``
is exact. Rounding and saturation apply to the real and imaginary parts
separately.

``round(S 2^(e - 11))`` is ``floor(S 2^(e - 11) + 1/2)``, which rounds half
up. With ``s = 11 - e``, this is ``(S + 2^(s - 1)) >> s`` (arithmetic shift)
for ``s > 0`` and ``S 2^(-s)`` for ``s <= 0``. ``sat16`` clamps to
``[-32768, 32767]``. A sample saturates when the clamp changes its real or
imaginary part.

Antenna ``8p + j`` leaves on lane ``j`` of port ``p``. Every port carries the
``tuser`` and ``tlast`` of the input beat.

7.2 Uplink
----------

One beat on every ``s_ant`` port leaves as exactly one ``m_layer`` beat, in
order. Layer ``k`` of a subcarrier in group ``g`` is

``z[k] = sat16(round(S[k] 2^(e_ul[g][k] - 11)))`` with
``S[k] = sum_a conj(v[g][k][a]) s[a]``

where ``v`` are the uplink weight mantissas as stored (not conjugated),
``s[a]`` is antenna ``a`` (lane ``j`` of port ``p`` for ``a = 8p + j``) and
``e_ul[g][k]`` is the signed ``ul_exp[k]`` of the side entry, one exponent per
active layer. Rounding and saturation
follow section 7.1. ``z[k]`` leaves on lane ``lane(k)``, and lanes that no
active layer uses carry zero. ``m_layer_tuser[15:0]`` and ``m_layer_tlast``
are those of port 0.

7.3 Zero output
---------------

Every subcarrier of a group that is unscheduled or muted in the serving bank
or has no active layer, of a symbol without a serving bank, and of a stale or
excess symbol, leaves as zero. Output beats keep the input's ``tuser`` and
``tlast``. Such a subcarrier takes one cycle, reads no weight word and
enables no column. A symbol without a serving bank or a stale symbol also
reads no side entry.

7.4 Symbol length
-----------------

A symbol opens with a beat whose ``symbol_start`` is set while no symbol is
open on that stream. Its length is ``N = 48 GROUP_ACTIVE``, with
``GROUP_ACTIVE`` sampled on that beat (0 is taken as 1, and values above
``NUM_GROUP`` as ``NUM_GROUP``). Beats that arrive while no symbol is open and
do not open one are dropped without an error. This is the case after a reset
and after a fault that ends a symbol early.

Every symbol leaves as exactly ``N`` beats with ``tlast`` on the last one.
Subcarrier ``i`` of a symbol belongs to group ``floor(i / 48)``. The handling
of a symbol that does not end cleanly is listed below. Position ``i`` is the
subcarrier at which the fault is seen. A completed subcarrier leaves as zero
with ``tuser`` holding the symbol's slot and ``symbol_start`` clear.

.. list-table:: Symbol length faults
   :header-rows: 1

   * - Event
     - Output
     - Error (slot, group)
   * - beat ``N - 1`` without ``tlast``
     - the beat leaves with ``tlast``, later beats are dropped until the next
       ``symbol_start``
     - ``SYMBOL_LENGTH`` (symbol slot, ``N / 48 - 1``)
   * - ``tlast`` on beat ``i < N - 1``
     - beat ``i`` leaves computed without ``tlast``, positions ``i + 1`` to
       ``N - 1`` are completed
     - ``SYMBOL_LENGTH`` (symbol slot, ``floor(i / 48)``)
   * - ``symbol_start`` at position ``i`` inside the symbol
     - positions ``i`` to ``N - 1`` are completed, then the beat opens the
       next symbol
     - ``SYMBOL_LENGTH`` (symbol slot, ``floor(i / 48)``)
   * - watchdog expiry before position ``i``
     - positions ``i`` to ``N - 1`` are completed, later beats are dropped
       until the next ``symbol_start``
     - ``WATCHDOG`` (symbol slot, ``floor(i / 48)``)

The watchdog counts the consecutive cycles in which a symbol is open and its
stream offers no beat (``s_layer_tvalid`` low, or any ``s_ant_tvalid`` low).
It restarts whenever a beat is offered, so backpressure from the array never
counts. After ``WATCHDOG`` such cycles in a row it expires in the next cycle,
and a beat offered in that cycle is not taken. A ``WATCHDOG`` value of 0
disables it. The expiry is decided one cycle ahead, so the count is compared
with the value that ``WATCHDOG`` held in the cycle before. A new value
therefore applies one cycle later than it would otherwise, which matters only
when it is written while a symbol is open.

The antenna ports move in lockstep. A subcarrier is taken only when every
port offers a beat, and all ``s_ant_tready`` bits are equal. When the ports
disagree on ``tuser`` or ``tlast``, the subcarrier is taken from every port,
leaves as zero and ``PORT_MISMATCH`` is logged (symbol slot, group of the
subcarrier). Port 0 then decides the framing of that subcarrier.

Ports are compared only for a subcarrier that the symbol takes. Beats that
are dropped because no symbol is open, including a subcarrier whose
``symbol_start`` is set on another port but not on port 0, are taken from
every port without a comparison and log no ``PORT_MISMATCH``. A mismatched
subcarrier whose port 0 beat opens a symbol is taken into that symbol,
leaves as zero and logs ``PORT_MISMATCH``.

A mismatched beat that also ends a symbol early or late with its ``tlast``
logs both errors, ``PORT_MISMATCH`` first. A mismatched beat whose
``symbol_start`` cuts the open symbol belongs to the symbol that it opens, so
``SYMBOL_LENGTH`` of the cut symbol is logged first and ``PORT_MISMATCH`` of
the new symbol after it. Errors are logged in the order of the subcarriers
that they describe. The array reports at most one error event per cycle
on its status, downlink first, and holds further events in a queue, so no
event is lost. ``STALE_SLOT`` and ``SYMBOL_COUNT`` are logged by the job
sequencer, not by the array.

7.5 SINR estimate
-----------------

On the ``tlast`` beat of every uplink symbol, and in ``SINR[i]``, stream lane
``i`` reports

``SINR_i = 10 log10(sum_g mu[g] / sum_g e[g])``

over the scheduled, unmuted groups ``g`` of the serving bank that place a
layer on lane ``i``, that is, an active layer ``k`` with
``layer_map[u_k] = i``. ``mu[g]`` is the MMSE gain ``[V H_p^H]_kk`` of that
layer and ``e[g] = 1 - mu[g] = sigma^2 [(G + sigma^2 I)^-1]_kk`` its error,
both computed by the weight engine. The estimate of a lane therefore belongs
to the layer that leaves on that lane (section 7.2), and a user that keeps its
lane in every descriptor of a slot is reported over all of its groups,
whatever its layer index ``k`` in each descriptor. The value is signed, in
units of 0.5 dB, and saturates at -63.5 and +63.5 dB. This is the
post-combining SINR predicted from the estimates and the noise term, and it
does not depend on the data carried.

A lane reports when at least one computed group of the symbol (scheduled,
unmuted, with at least one active layer) places a layer on it. Every other
lane reports ``0x80``, and so does every lane of a symbol that has no serving
bank, is stale or has no computed group. The sums cover every group of the
bank, including groups beyond the symbol's ``GROUP_ACTIVE``.

Two descriptors of one slot can place different own users (different bits of
``own_mask``) on the same lane in unmuted groups. One value cannot describe
two users, so such a lane reports ``0x80`` for every symbol served from that
bank, while the other lanes are unaffected. Software that needs an estimate
for every user keeps each user on one lane in all descriptors of a slot,
which is always possible with 16 lanes.

A descriptor with ``ul_noise`` 0 asks for zero-forcing combining, for which
the predicted SINR has no upper bound. The engine then writes ``e = 0`` for
every layer of its groups, following the definition of ``e`` rather than the
rounding left in ``1 - mu``. A lane whose error sum is zero reports +127, the
top code, which reads as 63.5 dB or more. A lane that also carries groups of
a descriptor with a nonzero noise term reports the ratio of its sums, to which
the noise-free groups add gain and no error.

The sums are ``G = gain_sum[i]`` and ``E = error_sum[i]`` of the serving bank
(``gain_sum_i``, 32-bit unsigned, indexed by stream lane, section 10), whose
flag ``mixed[i]`` marks a lane with two users. The reported code is selected
as listed below.

.. list-table:: SINR codes
   :header-rows: 1

   * - Lane
     - Code
   * - no layer in a computed group of the symbol, or no served symbol
     - ``0x80``
   * - ``mixed[i]`` set
     - ``0x80``
   * - ``G = 0`` (every layer on the lane collapsed, or a gain of zero)
     - ``0x80``
   * - ``G > 0`` and ``E = 0``
     - ``0x7F`` (+63.5 dB)
   * - ``G > 0`` and ``E > 0``
     - the log-domain value below

The log-domain value is formed as follows.

1. ``L(x) = 256 n + TAB[m]``, where ``n = floor(log2 x)`` is the position
   of the leading one of ``x`` and ``m`` is the five bits just below it
   (bits 30:26 of ``x 2^(31 - n)``).
2. ``TAB[m] = floor(256 log2(1 + (2m + 1) / 64) + 1/2)`` for ``m`` = 0 to 31
   (8 bits, from 6 to 253).
3. ``d = L(G) - L(E)``.
4. ``v = (1541 d + 2^15) >> 16``, where 1541 is ``20 log10(2) 2^8`` rounded.
5. The reported value is ``v`` clamped to ``[-127, 127]``, as an 8-bit two's
   complement.

The estimate is placed on ``m_layer_tuser[16 + 8i +: 8]`` of the ``tlast``
beat (zero on other beats) and on the status of the array in the cycle in
which that beat enters the ``m_layer`` buffer.

7.6 Weight and side reads
-------------------------

The first group of every symbol asks the job sequencer for the serving bank
(``sym_req``, with the stream and the slot of the ``symbol_start`` beat).
The request is made only after the stream's previous symbol has been
reported finished, so symbol ends and starts of one stream reach the
sequencer in order. The answer holds for the whole symbol. A symbol with
``bank_valid = 0`` or ``stale = 1`` leaves as zeros.

``sym_end`` is pulsed one cycle after the ``tlast`` beat of a symbol enters
its output buffer, which is after the last weight read of that symbol. When
both streams finish a symbol in one cycle, the downlink end is reported first
and the uplink end one cycle later.

For every group of a served symbol, the side entry is read once. When the
group is scheduled, unmuted and has ``K > 0`` active layers, its weight words
are then read from the serving bank with ``dir`` of the stream, one word per
cycle, layers ``k = 0`` to ``K - 1`` in order and ``NUM_ANT / 16`` quarters
of each layer in order. Only words of active layers are read. Every response
is expected exactly ``WS_READ_LATENCY`` cycles after its request. The word
fields that the array uses are listed below.

.. list-table:: Weight word read by the array
   :header-rows: 1

   * - Field
     - Meaning
   * - ``layer``
     - active layer index ``k``
   * - ``quarter``
     - antennas ``16 quarter`` to ``16 quarter + 15``
   * - ``data[24 i +: 12]``
     - real part of ``w[a][k]`` or ``v[k][a]`` for ``a = 16 quarter + i``
   * - ``data[24 i + 12 +: 12]``
     - imaginary part of the same weight

The loads of the next group are hidden behind the current group. Every
symbol starts with a load of its first group, because its bank is known only
after its request.

A group of a served symbol that a fault completed with zeros (section 7.4),
in part or as a whole, is read like any other group. Its side entry is read
once, and its weight words are read when it is scheduled, unmuted and has
``K > 0`` active layers, even when none of its subcarriers came from the
stream. It counts as a computed group for the lane map of section 7.5. Its
completed subcarriers still leave as zero and enable no column (section 7.3).

7.7 Stream arbitration and tolerance
------------------------------------

The array is shared between the streams group by group. Each stream keeps
its own framing, buffer, serving bank and symbol state, and every group uses
the bank of its own symbol, so no symbol mixes banks. When the shadow copy is
free, the next group is taken from the downlink if a downlink group is fully
buffered, otherwise from the uplink. The downlink goes first because its
output has an air-time deadline, and it waits at most for two uplink groups
(the one in progress and the one already loaded) and for its own load. Its
next group can complete only after the running group has left its two-group
buffer, so while both streams are backlogged the uplink takes the shadow copy
in between and the array alternates between the streams group by group. A
group whose input is still arriving never holds the array. This is why
arbitration by whole symbols fails: a symbol paced at 4 cycles per subcarrier
would hold the array for about 13,056 cycles of a 13,166-cycle symbol period
and starve the other stream.

The tolerance follows from the numbers below, for ``K`` active layers at full
band (3,264 subcarriers).

* The symbol period is ``T = 184,320 / 14 = 13,166`` cycles.
* The array time of one symbol is ``C = 3,264 ceil(K / 6) + O``. The symbol
  overhead ``O`` (result drain, bank request, side read and first-group load)
  is 47, 71 and 87 cycles at 6, 12 and 16 layers, taken from the symbol
  periods of section 7.8.
* While ``N`` symbols of downlink lead and uplink lag overlap, both streams
  deliver a symbol per ``T``. When ``2C > T`` the two streams together fall
  behind by ``2C - T`` cycles of array time per overlapping symbol, shared
  between them by the alternation, and either one can hold up to
  ``N (2C - T)`` cycles of it. After the overlap the array catches up at
  ``T - C`` per symbol, so the uplink finishes its slot at most
  ``D = N (2C - T) T / (T - C)`` cycles late. When ``2C <= T``, neither
  stream falls behind and ``D`` is zero.
* The bank of uplink slot ``n`` is released when the uplink finishes that
  slot, and the engine must then write slot ``n + 2`` into it before the
  downlink lead of slot ``n + 2`` begins. With an engine time of ``W`` cycles
  per slot, this requires ``N T + D <= 184,320 - W``.

The engine is designed for ``W`` of about 125,000 cycles. The requirement
allows ``W = 68 x 2,400 = 163,200``. The resulting tolerance of downlink lead
plus uplink lag is given below.

.. list-table:: Tolerated downlink lead plus uplink lag
   :header-rows: 1

   * - Active layers
     - ``C`` (cycles)
     - ``D`` per overlapping symbol
     - ``W = 125,000``
     - ``W = 163,200``
   * - 1 to 6
     - 3,311
     - 0
     - 4 symbols
     - 1 symbol
   * - 7 to 12
     - 6,599
     - 65 cycles
     - 4 symbols
     - 1 symbol
   * - 13 to 16
     - 9,879
     - 26,407 cycles
     - 1 symbol
     - none

The block therefore tolerates a downlink lead plus uplink lag of 4 symbols in
total up to 12 layers, and of 1 symbol at 13 to 16 layers. An engine at the
required 2,400 cycles per group leaves room for 1 symbol up to 12 layers and
none above.

Both sources must buffer what the array holds back. The bound ``N (2C - T)``
applies to the ``s_layer`` source as well as to the ``s_ant`` source, because
the downlink falls behind while the uplink drains its backlog. A radio sizes
its downlink lead and both source buffers from the figures below, per
overlapping symbol.

.. list-table:: Largest holdback of either stream per overlapping symbol
   :header-rows: 1

   * - Active layers
     - Array time ``2C - T``
     - Subcarriers
   * - 1 to 6
     - 0
     - 0
   * - 7 to 12
     - 32 cycles
     - 16
   * - 13 to 16
     - 6,592 cycles
     - about 2,200

7.8 Buffers and measured rates
------------------------------

The buffers of the array are listed below. Each one stalls its input when
full, and none can overflow. The stream input buffers are held in two-port
RAM and the others in flops.

.. list-table:: Apply array buffers
   :header-rows: 1

   * - Buffer
     - Depth
     - Contents
   * - stream input, one per stream
     - 96 subcarriers
     - two groups of framed subcarriers
   * - complete groups, one per stream
     - 4 entries
     - group index, first-group flag, slot
   * - error events, one per stream
     - 4 entries
     - pending error events
   * - ``m_ant``, one per port
     - 16 beats
     - downlink results, absorbing skew between ports
   * - ``m_layer``
     - 16 beats
     - uplink results

The rates below were measured by ``make test`` (``test_apply.py``, cases
``rate_16`` to ``rate_4``) with unpaced inputs and always-ready outputs. The
rate inside a symbol is the spacing of output beats. The symbol period adds
the symbol overhead ``O`` of section 7.7.

.. list-table:: Measured apply array rates (64 antennas, 4 groups per symbol)
   :header-rows: 1

   * - Active layers
     - Cycles per subcarrier in a symbol
     - Symbol period for 192 subcarriers
   * - 16
     - 3.0
     - 663 cycles
   * - 12
     - 2.0
     - 455 cycles
   * - 6
     - 1.0
     - 239 cycles
   * - 4 (16 antennas, layout preset)
     - 2.0
     - 410 cycles

7.9 Status and power
--------------------

The status events of the array are listed below. Each is a one-cycle pulse.

.. list-table:: Apply array status
   :header-rows: 1

   * - Field
     - Pulse
   * - ``sat_ant[p]``
     - a downlink subcarrier with at least one saturated sample on port ``p``
       enters the port's buffer. ``SAT_ANT[p]`` therefore counts saturated
       subcarrier-port events, at most one per port and subcarrier
   * - ``sat_layer[i]``
     - an uplink subcarrier whose lane ``i`` saturated enters the ``m_layer``
       buffer
   * - ``sinr_valid``, ``sinr``
     - the ``tlast`` beat of an uplink symbol enters the ``m_layer`` buffer,
       with the lanes of section 7.5
   * - ``err``
     - one error event of section 7.4

The column enables and the power figures are given in section 7.10.

7.10 Power management
---------------------

The power manager ``ivm_power_mgr`` drives one clock gate per apply-array
column and one enable per weight-engine unit. An enable is asserted only in
cycles in which its logic has work, so the clock power of the array and the
engine follows the traffic. Gating changes no output bit. Software sees it
only through the registers of this section.

Column ``c`` reports activity on ``column_enable_o[c]`` of the array in every
cycle in which a register of the column is written. These are the cycles in
which a shadow load word of one of its layers, the weight copy at the start
of a group in which it is active, or a pass in which it is active enters the
input registers of the column, the cycles of the load, the copy, the product,
the combining addition and the uplink tree stages that follow, and the one
cycle after a run of these in which its valid flags return to zero. The gate
enable of column ``c`` is this activity, or every cycle while
``PM_CTRL.FORCE_ON`` is set. Every register of column ``c`` (input registers,
weights, products, sums, the adder tree and the valid flags) is clocked by
the output of that gate and by nothing else. A weight, product or sum
register that is clocked outside the activity of its column (while
``FORCE_ON`` is set) holds its value, because it is written only under a
valid flag. The input registers are the exception. They follow their ports
in every clocked cycle and are read only under their registered valid flags.

A column that no layer of a group uses stays gated for the whole group. With
``K`` active layers in one pass, columns ``K`` to ``NUM_COLUMN - 1`` are
therefore never enabled. A zero subcarrier (section 7.3) enables no column.

The engine reports the activity of each unit on ``unit_active_o[u]``. The
power manager returns ``unit_active_o[u]``, or every cycle while
``FORCE_ON`` is set, on ``unit_clk_en_i[u]``, and the engine gates the
clock of unit ``u`` with it. The unit indices are listed below.

.. list-table:: Engine units
   :header-rows: 1

   * - ``u``
     - Unit
   * - 0
     - vector engine
   * - 1
     - load
   * - 2
     - orthonormalizer
   * - 3
     - projection
   * - 4
     - Gram
   * - 5
     - Cholesky
   * - 6
     - solve

A testbench counts the enables at the nets below, named from ``ivm_top``.
The column gates exist only in the inline build.

.. list-table:: Enable nets
   :header-rows: 1

   * - Enable
     - Net
   * - column ``c``, ``c`` = 0 to ``NUM_COLUMN - 1``
     - ``u_core.u_power_mgr.g_column[c].u_column_gate.en``
   * - engine unit ``u``, ``u`` = 0 to 6
     - ``u_core.u_weight_engine.unit_clk_en_i[u]``

7.10.1 Operand isolation
^^^^^^^^^^^^^^^^^^^^^^^^

The multiplier operands of a column are zero in every cycle in which the
column has no pass. The issue stage loads the layer sample of an idle column
with zero, and the column forces both its weight and its sample operand to
zero while it has no pass, because the antenna samples and the pass select
are shared and keep changing while other columns compute. The products of an
idle column are not written.

7.10.2 Weight store selects
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A weight macro is selected for a write only for a word that the engine
writes. The engine writes words of active layers (``k < K``) of unmuted
groups only, and the side entry that marks the group scheduled follows its
words. A weight macro is selected for a read only for a word of an active
layer of a scheduled, unmuted group of its bank, because the array reads
weight words only after the side entry of the group (section 7.6). A side macro is
read only for a scheduled group. The side read of an unscheduled group is
answered from the scheduled map with ``scheduled = 0`` and an all-zero
entry, and selects no macro. A bank clear resets the scheduled map and the
sums and selects no macro. Assertions in ``ivm_weight_store`` check every
weight read against the side entry of its group, and every group's weight
writes against the side entry that follows them.

7.10.3 Power registers
^^^^^^^^^^^^^^^^^^^^^^

The power registers are listed below. They are reset by the core reset, and
a bus reset leaves them unchanged.

.. list-table:: Power registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x070
     - ``PM_CTRL``
     - RW
     - 0x0000_0002
     - [0] ``FORCE_ON``: every column and unit enable asserted,
       [1] ``FREEZE``: the power counters hold
   * - 0x074
     - ``PM_WINDOW``
     - RO
     - 0
     - counted cycles
   * - 0x078
     - ``PM_CLEAR``
     - WO
     -
     - any write clears ``PM_WINDOW``, ``PM_COLUMN`` and ``PM_UNIT``
   * - 0x07C
     - ``PM_STATUS``
     - RO
     - 0
     - [7:0] column enables, [14:8] unit enables, one cycle old
   * - 0x0C0 + 4c
     - ``PM_COLUMN[c]``
     - RO
     - 0
     - cycles with the enable of column ``c`` asserted (c = 0 to 7)
   * - 0x0E0 + 4u
     - ``PM_UNIT[u]``
     - RO
     - 0
     - cycles with the enable of engine unit ``u`` asserted (u = 0 to 6)

In every core cycle in which ``FREEZE`` is clear and the window is not full,
``PM_WINDOW`` adds one, and each ``PM_COLUMN[c]`` and ``PM_UNIT[u]`` adds one
if its enable was asserted in the cycle before. The window is full when
``PM_WINDOW`` reads 0xFFFF_FFFF, after 2^32 - 1 counted cycles (11.65 s at
368.64 MHz). Every power counter then holds, as with ``FREEZE`` set, until
``PM_CLEAR`` is written. All counters of a window therefore cover the same
cycles, none exceeds ``PM_WINDOW`` and none wraps, and the duty read from a
full window is that of its first 2^32 - 1 cycles. A write to ``PM_CLEAR``
sets them all to zero at once,
whatever its strobes, and a count in the same cycle is lost. The duty of an
enable over a window is ``PM_COLUMN[c] / PM_WINDOW``. Software clears the
counters, clears ``FREEZE``, waits, then sets ``FREEZE`` before it reads
them, so that every value covers the same cycles. ``FREEZE`` is set by the
core reset, so the counters read zero until software clears it.
``PM_COLUMN[c]`` for ``c`` at or above ``NUM_COLUMN`` reads zero, as does
every ``PM_COLUMN`` of the weights-only build. ``FORCE_ON`` is for debug. It
changes no output bit and makes every enable count in every cycle.

While the core is in reset, every column reports no activity and every column
gate is closed. The engine unit gates are open while the core is in reset
and for one cycle after it, so that every flop behind them is reset. The
enables that ``PM_STATUS`` and the counters report do not include these
cycles.

7.10.4 Power target
^^^^^^^^^^^^^^^^^^^

The requirement is that every column gate enable of ``ivm_top`` is asserted
in at most 12% of cycles at the full preset, with 4 active layers, a quarter
of the active groups scheduled and the streams paced at the full-band rate
of 4 cycles per subcarrier. A testbench counts the enable nets above with
``FORCE_ON`` clear. Its window opens at the first input beat of the measured
symbols and closes when their last output beat leaves. The symbols are those
of TDD operation, one symbol in flight at a time on either stream, because
the full-band rate is the air rate of both directions together.

Note that both streams at the full-band rate at the same time carry twice
the air-time traffic. At 4 layers and a quarter of groups the products alone
then fill 12.5% of cycles in columns 0 to 3, so that case cannot meet the
requirement, and it is measured and reported, not checked. The layout
preset has two columns, so 4 layers take two passes and its products alone
fill 12.5% of cycles with one stream. Its figure is reported beside the
requirement and is not checked against it.

The duties below were measured by ``make test``
(``dv/tests/apply/test_apply.py``, case ``column_duty``), which counts
``column_enable_o`` of the array while it runs behind its power manager with
``FORCE_ON`` clear, so the count equals that of the gate enables. Each stream carried two symbols of 8
groups with groups 1 and 6 scheduled, 4 active layers and one subcarrier
every 4 cycles, and the window ran from the first input beat to the last
output beat.

.. list-table:: Measured column enable duty
   :header-rows: 1

   * - Build
     - Downlink alone
     - Uplink alone
     - Both streams at once
   * - full preset, columns 0 to 3 (4 and 5 never enabled)
     - 7.3%
     - 7.7%
     - 13.6%
   * - layout preset, both columns (two passes)
     - 13.3%
     - 13.5%
     - 25.3%

Against the products alone, the excess per scheduled group is the shadow
load of the column's layers, the weight copy, the pipeline tail and the
cycle that clears the valid flags. The input registers of the column add one
cycle to every load run and one to every pass run.

8. Weights-Only Build
=====================

The weights-only build (``ivm_top_weights``) computes the same weights as the
inline build and writes them to memory instead of applying them. It has no
apply array and no sample streams. It keeps the register port, the channel
stream ``s_chan`` and ``irq`` of section 2, and adds an AXI4 master ``m_axi``
with 512-bit data and 64-bit addresses. Descriptors are fetched by the master
from a ring in memory, and every group's weight sets, exponents and side
fields are written to the address that its descriptor names. After the last
write of a slot has been answered, the master writes a status record for the
slot and raises an interrupt. The register port, the descriptor fields, the
acceptance rules, the channel ingest and the arithmetic are those of sections
2 to 6, except where this section says otherwise. ``BUILD[31]`` reads 1.

8.1 Memory port
---------------

``m_axi`` is an AXI4 master on ``clk`` with the standard signal names. The
ID width is 4 bits. The master drives every ID to zero, so the write
responses and the read data return in issue order. The signals are listed
below, with the value that the master drives on each fixed field.

.. list-table:: ``m_axi`` signals
   :header-rows: 1

   * - Signals
     - Dir
     - Width
     - Description
   * - ``m_axi_awid``, ``m_axi_arid``
     - out
     - 4
     - 0
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - out
     - 64
     - burst address, a multiple of 64
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - out
     - 8
     - beats minus one, at most 15 for writes and 3 for reads
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - out
     - 3
     - 6 (64 bytes per beat)
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - out
     - 2
     - 1 (INCR)
   * - ``m_axi_awlock``, ``m_axi_arlock``
     - out
     - 1
     - 0
   * - ``m_axi_awcache``
     - out
     - 4
     - 2 (normal, non-cacheable, non-bufferable)
   * - ``m_axi_arcache``
     - out
     - 4
     - 3 (normal, non-cacheable, bufferable)
   * - ``m_axi_awprot``, ``m_axi_arprot``
     - out
     - 3
     - 0
   * - ``m_axi_awqos``, ``m_axi_arqos``
     - out
     - 4
     - 0
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - write address handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 512, 64, 1
     - data, all strobes set, last beat of the burst (``m_axi_wlast`` is low
       while ``m_axi_wvalid`` is low)
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - write data handshake
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 4, 2
     - write response
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - write response handshake
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 4, 512, 2, 1
     - read data
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - read data handshake

Every burst is INCR with full 64-byte beats and never crosses a 4 KB
boundary. Bytes are little-endian, so bit ``b`` of a beat is bit ``b mod 8``
of byte ``floor(b / 8)`` at the beat address. ``m_axi_bid`` and ``m_axi_rid``
are ignored. A response of OKAY or EXOKAY is a success, and SLVERR or DECERR
is an error (section 8.6). At most 8 write bursts and 1 read burst are
outstanding, and the status record writes count among the 8 write bursts.

The address of a write burst is queued in the cycle in which the first beat
of the burst is read from the bank, and a queued address is always issued,
whatever responses, errors or stop requests follow. The write data of a burst
can reach the port before its address handshake (as AXI4 allows) but never
before its address is queued, so the slave never holds data without a
matching address to come.

8.2 Registers
-------------

The registers of this build occupy offsets 0x080 to 0x0A8 and follow the
rules of section 3, and offsets 0x0AC to 0x0BC are answered SLVERR.
Descriptors reach the queue only from the ring. ``DESC_DATA`` still holds its
staged words, but every write to ``DESC_PUSH`` is refused as if the queue were
full (SLVERR, ``QUEUE_FULL`` logged), and ``STATUS[5]`` reads 1.
``DESC_LEVEL`` and ``STATUS[4:0]`` read the queue level as before.
``IRQ_STATUS[1]`` (slot ready) is set when a status record has been written
(section 8.5), rather than when a bank becomes complete. The registers that
belong to the apply array and the streams (``SAT_ANT``, ``SAT_LANE``,
``SINR``, ``CNT_SATURATION`` and the stream fields of ``STATUS`` and
``SLOT_STATUS``) keep their reset values. The new registers are listed
below.

.. list-table:: Weights-only registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x080
     - ``RING_BASE_LO``
     - RW
     - 0
     - [31:6] address bits 31:6 of ring entry 0, bits 5:0 read as zero
   * - 0x084
     - ``RING_BASE_HI``
     - RW
     - 0
     - [31:0] address bits 63:32 of ring entry 0
   * - 0x088
     - ``RING_SIZE``
     - RW
     - 0
     - [15:0] entries in the ring. A write also clears ``RING_PROD`` and
       ``RING_CONS``
   * - 0x08C
     - ``RING_PROD``
     - RW
     - 0
     - [15:0] producer index, written by software as the doorbell
   * - 0x090
     - ``RING_CONS``
     - RO
     - 0
     - [15:0] consumer index, the next entry to be fetched
   * - 0x094
     - ``STATUS_BASE_LO``
     - RW
     - 0
     - [31:6] address bits 31:6 of status entry 0, bits 5:0 read as zero
   * - 0x098
     - ``STATUS_BASE_HI``
     - RW
     - 0
     - [31:0] address bits 63:32 of status entry 0
   * - 0x09C
     - ``STATUS_SIZE``
     - RW
     - 0
     - [15:0] entries in the status area. A write also clears
       ``STATUS_COUNT``
   * - 0x0A0
     - ``STATUS_COUNT``
     - RO
     - 0
     - [31:0] status records written, wrapping at 2^32
   * - 0x0A4
     - ``AXI_STATUS``
     - RO
     - 0
     - [3:0] write bursts outstanding, [4] read burst outstanding, [5] a
       slot is being written out, [6] a status record is outstanding, [7]
       the port is quiet after a stop
   * - 0x0A8
     - ``AXI_CTRL``
     - RW
     - 0
     - [0] ``STOP``: start no new burst

Write bursts, including status records, are counted in ``AXI_STATUS[3:0]``
from the cycle in which their address is queued until their response has
been taken. ``AXI_STATUS[5]`` is set while a group record is being issued,
while a group computed into a bank has not yet been issued, and while a
complete bank waits for its status record to be issued. ``AXI_STATUS[6]`` is
set from the issue of a status record until its response. ``AXI_STATUS[7]``
is described in section 8.7.

A write to ``RING_SIZE`` or ``STATUS_SIZE`` clears the indices and count
named in the table whatever its byte strobes, and updates only the bytes
whose strobes are set. ``GROUP_ACTIVE``, ``WATCHDOG`` and ``SLOT_TIMEOUT``
can be written and read back but have no effect in this build.

``RING_BASE`` and ``RING_SIZE`` must be written only while ``CTRL.ENABLE`` is
clear and no read burst is outstanding (``AXI_STATUS[4]`` clear).
``RING_PROD`` can be written at any time. ``STATUS_BASE`` and ``STATUS_SIZE``
must be written only while no slot is being written out and no status record
is outstanding (``AXI_STATUS[6:5]`` clear). Otherwise the outcome is
undefined.

8.3 Descriptor ring
-------------------

The ring holds ``RING_SIZE`` entries of 64 bytes. Entry ``i`` is at
``RING_BASE + 64 i`` and holds one descriptor of section 4, word ``w`` at byte
offset ``4 w``. Software fills entries from ``RING_PROD`` onward and then
writes the index after the last filled entry, modulo ``RING_SIZE``, to
``RING_PROD``. The ring is empty when ``RING_PROD`` equals ``RING_CONS``, so
it holds at most ``RING_SIZE - 1`` descriptors.

While ``CTRL.ENABLE`` is set, ``RING_SIZE`` is not zero, ``RING_PROD`` is
below ``RING_SIZE`` and ``RING_PROD`` differs from ``RING_CONS``, the master
reads entries in ring order, starting at ``RING_CONS``. A read burst takes
1 to 4 entries and stops at ``RING_PROD``, at the end of the ring, at a
4 KB boundary and at the room left in the descriptor queue. An entry from
``RING_PROD`` onward is therefore never read, and a fetched descriptor never
waits for the queue. For example, with ``RING_SIZE`` 64, ``RING_CONS`` 0 and
``RING_PROD`` 1, the burst reads entry 0 alone. Each entry is pushed into the
descriptor queue as it arrives, and ``RING_CONS`` then advances by one,
wrapping to zero at ``RING_SIZE``.
An entry before ``RING_CONS`` has been read and can be rewritten. Clearing
``CTRL.ENABLE`` stops new read bursts, and a burst already issued completes.
A ``RING_PROD`` value at or above ``RING_SIZE`` stops fetching until it is
corrected.

The master holds at most 32 descriptors, counting those in the queue. A
descriptor is held from the cycle in which its read data is taken until the
write-out of its last group has started. The write-out takes the held
descriptors in fetch order, and a rejected descriptor is released when the
write-out reaches it, so it counts toward the 32 while an earlier descriptor
waits for its groups.
Fetching pauses while 32 are held. The write-out of a group waits only for
the engine to compute it, never for a later descriptor or a status record,
so a slot of any number of descriptors passes through the 32 without a hang.

The acceptance rules of section 4.1 apply unchanged, and a rejected
descriptor is logged as ``DESC_REJECT`` as in the inline build. The symbol
counts in word 6 are ignored.

8.4 Group records
-----------------

Every group of an accepted descriptor is written as one record of
``R = 4 + 2 L Q`` beats (64 bytes each), where ``L = NUM_LAYER``,
``N = NUM_ANT`` and ``Q = N / 16``. The record of group ``g`` starts at

``A(g) = D + (g - first_group) 64 R``

where ``D`` is ``dest_addr`` (descriptor words 8 and 9) with bits 5:0 taken
as zero. ``R`` is 132 beats (8,448 bytes) at the full preset and 12 beats
(768 bytes) at the layout preset. The record layout is listed below.

.. list-table:: Group record
   :header-rows: 1

   * - Byte offset
     - Size
     - Contents
   * - 0
     - 64
     - side beat (below)
   * - 64 + 4 k
     - 4
     - ``gain[k]`` for ``k`` = 0 to 15, unsigned Q1.23 in bits 23:0, bits
       31:24 zero (Ivinghoe-MIMO Numerics Specification, section 9)
   * - 128 + 4 k
     - 4
     - ``error[k]`` for ``k`` = 0 to 15, in the format of ``gain[k]``
   * - 192
     - 64
     - zero
   * - 256 + 4 (k N + a)
     - 4
     - downlink weight ``w[a][k]`` of antenna ``a`` and layer ``k``
   * - 256 + 4 (L N + k N + a)
     - 4
     - uplink weight ``v[k][a]`` of layer ``k`` and antenna ``a``

A weight occupies 32 bits, with the real mantissa in bits 15:0 and the
imaginary mantissa in bits 31:16, each sign-extended from 12 bits. The
downlink weight of layer ``k`` and antenna ``a`` stands for
``w 2^(dl_exp - 11)`` and the uplink weight for ``v 2^(ul_exp[k] - 11)``
(Ivinghoe-MIMO Numerics Specification, sections 8 and 9). For ``k`` below the
number ``K`` of set bits of ``own_mask``, the weights are those that the
engine wrote into the bank, including the zero weights of a collapsed layer.
The weights of layers ``k >= K`` are zero. A muted group has zero weights,
zero gains and errors, and its side beat carries ``slot``, ``group``,
``muted``, ``K``, ``own_mask``, ``layer_map``, ``cal_count`` and
``cal_enable``, with every other field zero.
Every record is written whole, so the memory image of a slot depends only on
its descriptors, its channel estimates and the registers of section 3.

The side beat is a sequence of 32-bit words, listed below. Bits not listed
are zero.

.. list-table:: Side beat of a group record
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - ``slot``
   * - 0
     - 14:8
     - ``group``
   * - 0
     - 16
     - ``muted``
   * - 0
     - 28:24
     - ``K``, the number of set bits of ``own_mask``
   * - 1
     - 15:0
     - ``own_mask``
   * - 1
     - 31:16
     - ``collapsed``, bit ``k`` for collapsed layer ``k``
   * - 2, 3
     - 63:0
     - ``layer_map``, lane of own user ``u`` in bits ``4u+3:4u``
   * - 4
     - 7:0
     - ``dl_exp``, signed
   * - 4
     - 19:16
     - ``rank``, neighbor rows kept
   * - 5 to 8
     - 8 (k mod 4) + 7 : 8 (k mod 4) of word 5 + k / 4
     - ``ul_exp[k]`` of layer ``k`` (0 to 15), signed
   * - 9
     - 7:0
     - ``cal_count``, commit count of the group's bank (section 5.7)
   * - 9
     - 8
     - ``cal_enable``, active calibration enable of the group's bank

8.5 Status records
------------------

After every write of a slot's group records has been answered, the master
writes one status record of 64 bytes for the slot. Records are numbered
``n`` from zero since reset or since ``STATUS_SIZE`` was last written, and are
placed at consecutive entries of the status area. Entry ``i`` is at
``STATUS_BASE + 64 i``. The entry index starts at zero, advances by one with
every record and wraps to zero at ``STATUS_SIZE`` (``STATUS_SIZE`` 0 is taken
as 1), so it equals ``n mod STATUS_SIZE`` until ``n`` wraps at 2^32. When the
write response of record ``n`` returns, ``STATUS_COUNT`` becomes ``n + 1``,
``IRQ_STATUS[1]`` is set and, for a slot record, the slot's bank is released.
A fetch-failure record releases no bank. There is no flow control on the
status area, so software must read records before they are overwritten.

Word 0 carries a phase bit. It is 1 for every record of the first pass over
the status area and is inverted at each later pass, so a status area that
software has cleared to zero never reads as a written record, and an entry
left from the previous pass is told apart by its phase. The fields are listed
below, and bits not listed are zero.

.. list-table:: Status record
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - ``slot``, zero for a fetch failure
   * - 0
     - 9:8
     - ``status``: 0 ok, 1 write failed, 2 fetch failed, 3 incomplete
   * - 0
     - 19:16
     - ``code``: 0 when ok, 2 (``DESC_REJECT``) when incomplete, 11
       (``AXI``) otherwise
   * - 0
     - 31
     - phase, 1 in the first pass over the status area
   * - 1
     - 7:0
     - ``groups``: groups written (below)
   * - 2
     - 31:0
     - ``n``, the sequence number of the record
   * - 3
     - 15:0
     - ring index of the failed entry (fetch failure only)
   * - 3
     - 17:16
     - the first error response (``bresp`` or ``rresp``), 0 when ok
   * - 4
     - 15:0
     - ``first``, ring index of the slot's first accepted descriptor
   * - 4
     - 31:16
     - ``last``, ring index of the slot's last accepted descriptor
   * - 5
     - 15:0
     - ``rejected``, descriptors of the slot rejected while it held its bank
   * - 5
     - 31:16
     - ``lost``, other rejected descriptors (below)

``groups`` is the number of groups of the slot that precede the group of the
first error response, in write order. For an ok or incomplete slot it is the
number of groups of the slot's accepted descriptors, and for a fetch failure
it is zero. ``first``, ``last`` and ``rejected`` are zero in a fetch-failure
record.

A rejected descriptor (section 4.1) counts in ``rejected`` of a slot record
when its slot is held by a bank whose status record has not yet been issued.
A descriptor rejected between two accepted descriptors of a slot, or a
rejected ``end_of_slot`` descriptor that closes the slot, therefore always
counts against that slot. Every other rejected descriptor counts in ``lost``
of the next status record issued, of either kind. Both counts wrap at 2^16.
A slot record with ``rejected`` above zero and no write error has ``status``
3. A write error takes precedence, and its record still carries the count.

A slot whose descriptors are all rejected never takes a bank and gets no
status record. Its rejections count in ``lost``. A descriptor lost to a read
error has its own fetch-failure record (section 8.6) and is not counted
again, so a dropped entry between ``first`` and ``last`` of a slot is found
by its ring index. A dropped ``end_of_slot`` entry leaves its slot open
until a descriptor of a later slot is accepted, and the slot record is
written only then.

The status record of a slot is written after the slot's bank has become
complete (section 5.1), so a slot must be closed by an ``end_of_slot``
descriptor or by a descriptor of a later slot. When a slot record and a
fetch-failure record are both ready to be issued, the slot record goes
first. Status records are otherwise issued in the order of the events that
cause them.

8.6 Slots, banks and errors
---------------------------

The weight store is the staging buffer of the master. The engine writes a
slot into a bank as in section 5.1, and the master reads each group out of
the bank after its side entry has been written. A bank becomes free when the
write response of its slot's status record has returned, and it is then
handed to the next slot as in section 5.1. In this build no symbol ever
starts, so no slot is declared late and ``STALE_SLOT``, ``SYMBOL_COUNT``,
``LATE_JOB``, ``IRQ_STATUS[2]`` and ``IRQ_STATUS[3]`` never occur.

No stream ever begins a slot either, so the slot record window of section 5.2
never moves. The slot of the last accepted descriptor is instead forgotten in
the cycle in which the write response of that slot's status record returns,
unless a descriptor of a later slot has been accepted by then. The next
descriptor is then not compared with it, so a slot of any number is accepted
after a pause of any length, and a descriptor that names the forgotten slot
again opens it as a new slot.

An error response on a write of slot ``s`` aborts the slot. ``AXI`` is logged
with slot ``s`` and the group of the failed burst. Bursts already issued
complete. The group record whose bursts are being issued when the error
response returns is finished, so every burst of it is issued, and no record of
a later group of the slot is started. The engine still computes those groups
and the bank still completes. The failed status record is then written and the
bank released as for an ok slot, and later slots go on. A failed slot's records
after the first error are undefined in memory. Software that needs them posts
the slot again and sends its channel estimates again. Once the status record of
the failed slot has been answered, its descriptors are accepted under the same
slot number while no later slot has been accepted, and otherwise need a slot
number later than the last accepted one (section 4.1). An error response on the
status record write itself logs ``AXI`` with the slot of the record (0 for a
fetch-failure record) and group 127, and the record still counts as written.
Its entry then holds whatever it held before, which software detects by the
phase bit and by ``n`` in word 2.

The status record of a slot is written only after every one of its groups has
arrived on ``s_chan`` and been computed, because this build has no symbols and
no slot is ever declared late. A slot whose channel estimates stop arriving
therefore holds its bank. The ingest takes the tasks of its groups only a few
ahead of their estimates, so the next slot can wait at the head of the queue
for their dispatch (section 5.1), and the slot after it waits for a bank. The
stalled slot is released only when the missing groups arrive, when a later
group arrives and mutes them (section 5.4), or by a core reset (section 8.7).
This is a limitation of the build.

An error response on a descriptor read drops that entry. It is not pushed
into the queue, ``RING_CONS`` still advances past it, ``AXI`` is logged with
slot 0 and group 126, and a status record with ``status`` 2 and the ring
index of the entry is written. Every beat of the burst is taken, including
those after a failed beat, and each failed entry of the burst gets its own
status record, in ring order. No new read burst is issued until every such
record has been answered, so later entries are fetched after that. Other
descriptors, of the same slot or not, go on.

8.7 Resets
----------

AXI4 has one reset per interface. A core reset abandons every outstanding
transaction, so the memory side of ``m_axi`` must either be reset together
with ``rst_n`` or be brought to rest first by the stop sequence below.

Setting ``AXI_CTRL.STOP`` lets every burst already started complete, and
then no new read burst, group record or status record is started. A group
record whose first burst has been issued is finished whole. ``AXI_STATUS[7]``
reads 1 while ``STOP`` is set, no group or status record is being issued, no
write burst is outstanding and no read burst is outstanding. Once it reads 1
it stays 1 until ``STOP`` is cleared or the core is reset. The engine and the
descriptor queue keep running while the port is stopped, and the port
resumes where it stopped when ``STOP`` is cleared. To reset the core in an
SoC whose interconnect is not reset with ``rst_n``, software sets ``STOP``,
waits for ``AXI_STATUS[7]``, and only then asserts ``rst_n``. Slots without a
status record at that point must be posted again after the reset.

While ``rst_n`` is asserted, the master holds ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_bready`` and ``m_axi_rready``
low and ignores ``m_axi_awready``, ``m_axi_wready``, ``m_axi_arready``,
``m_axi_bvalid`` and ``m_axi_rvalid``. The port is enabled by a register
that the core reset clears and that is set at e3, one edge after the core
has left reset (section 6), so no ``m_axi`` transfer completes before e4.
The registers
of section 8.2 return to zero, the banks and the queue are emptied, and the
memory written by an abandoned burst is undefined. After the reset the master
issues nothing until the ring has been set up again and ``CTRL.ENABLE`` has
been set.

A bus reset (``s_axil_aresetn``) alone behaves as in section 6. The master
keeps fetching and writing, slots keep completing, and status records and
interrupts are produced as before. Register writes, including doorbells, are
not accepted while the bus half is in reset.

8.8 Order
---------

The order guarantees of the master are listed below. Anything not listed is
free. In particular, the beats and bursts of one slot, of one group and of
different slots can reach memory in any order, and records of slot ``s + 1``
can be written before the status record of slot ``s``.

* Every write of a slot's group records has been answered before its status
  record is issued. Every write is non-bufferable, so its response comes from
  the final destination. Once a status record is visible (or
  ``STATUS_COUNT`` or ``IRQ_STATUS[1]`` show it), every record of that slot
  is therefore in memory.
* Status records are issued one at a time, in ``n`` order.
* Descriptors are read and pushed in ring order, and ``RING_CONS`` passes an
  entry only after its read data has been taken.
* When two records overlap in memory, which one lands last is free.

8.9 Throughput
--------------

A group record is read from the bank at one beat per cycle, except in cycles
in which the engine writes the same macro. It is split into bursts of 16
beats, and a burst also ends at a 4 KB boundary, after which the next one
again takes up to 16 beats. At the full preset a record of 132 beats
therefore takes 9 bursts when it starts on a 1 KB boundary, and 9 or 10 at
any other start, although it crosses 2 or 3 boundaries. The write-out of consecutive groups overlaps. The first burst of the next group
is issued as soon as that group has been computed and the last burst of the
previous group has been issued, without waiting for responses.

With 8 bursts outstanding and a write latency of ``T`` cycles, at most 8
bursts are answered every ``T`` cycles, so a record of ``B`` bursts takes at
least ``B T / 8`` cycles in steady state. This stays below the engine's time
per group (about 1,100 cycles without nulls and about 2,100 with 8 nulls)
for every ``T`` up to 600 cycles, because 10 x 600 / 8 is 750 cycles. Above
about 880 cycles of latency the write-out of unaligned records falls behind
the engine without nulls, and the bank of a slot is then released later
(section 8.6). The measured figures are listed below.

.. list-table:: Measured weights-only throughput
   :header-rows: 1

   * - Case
     - Cycles per group
     - Target
     - Test
   * - 64 antennas, 16 layers, empty nulling set, write latency 50 to 200
       cycles, random stalls on every channel
     - 1,148
     - 2,400 (with 8 nulls)
     - ``test_weights_rate.py`` (``make test``)
   * - 64 antennas, 16 layers, 8 nulls, same memory
     - 2,116
     - 2,400
     - ``test_weights_rate.py`` (``make test``)


9. Errors and Interrupts
========================

Every error event sets bit ``c`` of ``ERR_STATUS`` for its code ``c``,
increments ``ERR_COUNT`` and sets ``IRQ_STATUS[0]``. The first event after
``ERR_STATUS`` was last cleared to zero is recorded in ``ERR_FIRST``. The
error codes, the slot and group that each records and the outcome for the
data are listed below.

.. list-table:: Error codes
   :header-rows: 1

   * - Code
     - Name
     - Event
     - Slot and group recorded
     - Counter
     - Outcome
   * - 1
     - ``LATE_JOB``
     - a slot is declared late
     - late slot, 0
     - ``CNT_LATE_JOB``
     - the slot is served from the fallback bank or leaves as zeros, and a
       bank being written for it is abandoned (section 5.2)
   * - 2
     - ``DESC_REJECT``
     - a descriptor is rejected
     - its slot and first group
     - ``CNT_DESC_REJECT``
     - the descriptor is dropped and its groups stay unscheduled
       (section 4.1)
   * - 3
     - ``QUEUE_FULL``
     - a push into a full queue, or any push in the weights-only build
       (section 8.2)
     - staged slot and first group
     - none
     - the push is answered SLVERR and the descriptor is dropped (section 4)
   * - 4
     - ``GROUP_MALFORMED``
     - a channel group fails its checks
     - expected slot and group
     - ``CNT_GROUP_MALFORMED``
     - the group is discarded and written as muted (section 5.4)
   * - 5
     - ``GROUP_ORDER``
     - a channel group is skipped or drained
     - the skipped group, or the slot and group of the drained arrival
     - ``CNT_GROUP_MALFORMED``
     - a skipped group is written as muted, an early group is drained
       (section 5.4)
   * - 6
     - ``SYMBOL_LENGTH``
     - a symbol is shorter or longer than its length
     - symbol slot, group at the fault
     - none
     - the symbol is completed with zeros or ended at its length
       (section 7.4)
   * - 7
     - ``PORT_MISMATCH``
     - antenna ports disagree on one subcarrier
     - symbol slot, group at the fault
     - none
     - the subcarrier leaves as zero (section 7.4)
   * - 8
     - ``STALE_SLOT``
     - a symbol of an older slot
     - symbol slot, 0
     - none
     - the symbol leaves as zeros (section 5.2)
   * - 9
     - ``SYMBOL_COUNT``
     - a symbol beyond its slot's declared count
     - symbol slot, 0
     - none
     - the symbol leaves as zeros (section 5.2)
   * - 10
     - ``WATCHDOG``
     - the symbol watchdog expired
     - symbol slot, group at the fault
     - none
     - the rest of the symbol is completed with zeros (section 7.4)
   * - 11
     - ``AXI``
     - an AXI4 error response (weights-only build)
     - job slot and group, or group 126 and 127 (section 8.6)
     - none
     - a write error ends the group records of the slot, a read error drops
       the ring entry, and a status record reports it (section 8.6)
   * - 12
     - ``CAL_RANGE``
     - a ``CAL_COEF`` write of magnitude above 1.0
     - 0, antenna index
     - none
     - the write is answered SLVERR and the coefficient keeps its value
       (section 3.2)
   * - 13
     - ``CAL_PENDING``
     - a ``CAL_CTRL`` or ``CAL_COEF`` write while ``PENDING`` is set
     - 0, antenna index or 0 for ``CAL_CTRL``
     - none
     - the write is answered SLVERR and changes nothing (section 3.2)

Events reach the log from six sources: the job sequencer (codes 1, 2, 8 and
9), the channel ingest (4 and 5), the apply array (6, 7 and 10), the
register file (3, 12 and 13), and the write-out and the fetch of the AXI4
master (11).
Each source reports at most one event per cycle. The sequencer and the apply
array queue the events that arise together and report them one per cycle,
the sequencer in code order and the array downlink first, so none is lost.
When several sources report in one cycle, ``ERR_COUNT`` adds every event
and ``ERR_FIRST`` takes the one with the lowest code. Of two ``AXI`` events in
one cycle, ``ERR_FIRST`` takes that of the write-out. Every event counts in
``ERR_COUNT``, and the counter column of the table names the further counter
that it adds to.

No error stops the block or needs a reset. The outcome in the table applies
to the slot, group, symbol or descriptor concerned, and the block goes on
with the next one. A bit of ``ERR_STATUS`` stays set until software writes
it as 1, and ``ERR_COUNT`` is cleared by any write (section 3.1). The way
normal operation resumes after each error is listed below.

.. list-table:: Recovery
   :header-rows: 1

   * - Codes
     - Recovery
   * - 1, 8, 9
     - No action is needed. Each stream is served normally from the first
       slot whose bank is complete before its first symbol.
   * - 2
     - A corrected descriptor can be pushed. It is accepted if it passes the
       checks of section 4.1 against the last accepted descriptor.
   * - 3
     - The descriptor is still staged in ``DESC_DATA``, so software writes
       ``DESC_PUSH`` again once ``STATUS[5]`` is clear. The weights-only
       build takes descriptors from its ring only (section 8.3).
   * - 4, 5
     - No action is needed. The next channel group is matched against the
       next expected group.
   * - 6, 10
     - No action is needed. The next ``symbol_start`` beat opens a new
       symbol.
   * - 7
     - No action is needed. The next subcarrier is compared again.
   * - 11
     - After a write error, software that needs the records of the failed
       slot posts the slot again as section 8.6 describes. After a read
       error, the dropped descriptor can be written into a later ring entry.
       Other slots go on in both cases.
   * - 12
     - The coefficient is scaled to a magnitude of at most 1.0 and written
       again. The table in force is not affected.
   * - 13
     - Software waits until ``CAL_STATUS.PENDING`` is clear and writes
       again. The commit in progress is not affected.

Rank drops, collapsed layers, pivot-floor hits and saturations (including
those of the basis, the projection and the solve) are counted, not logged as
errors.

The interrupt sources are listed below. An event sets its bit of
``IRQ_STATUS``, which stays set until software writes it as 1. The delay from
the port transfer that causes an event to the cycle in which its unit reports
it is not specified, so software must not expect ``irq`` a fixed number of
cycles after a port event.

.. list-table:: Interrupt sources
   :header-rows: 1

   * - Bit
     - Source
     - Set when
   * - 0
     - error
     - any error event of the table above
   * - 1
     - slot ready
     - a bank becomes complete (section 5.1), or in the weights-only build
       a status record has been written (section 8.5)
   * - 2
     - downlink swap
     - the downlink stream begins a slot that a complete bank holds, the
       swap of section 5.2
   * - 3
     - uplink swap
     - the uplink stream begins a slot that a complete bank holds, the swap
       of section 5.2

10. Internal Boundaries
=======================

Both tops instantiate ``ivm_core``, which contains the register port, the
job sequencer, the channel ingest, the weight engine, the weight store and the
power manager. The inline top adds the apply array and its streams, and the
weights-only top adds the AXI4 master. ``ivm_core`` takes the build as its
``WEIGHTS_ONLY`` parameter, which selects the source of descriptors (the
register window or the ring), the meaning of slot ready and whether the
column clock gates exist.

The units exchange request and response structs defined in ``ivm_pkg``, and
every module takes them as type parameters. The boundaries are listed below.

.. list-table:: Unit boundaries
   :header-rows: 1

   * - From
     - To
     - Types
     - Contents
   * - ``ivm_axil_cdc``
     - ``ivm_regs``
     - ``ivm_reg_req_t``, ``ivm_reg_rsp_t``
     - one register access in flight, one response each
   * - ``ivm_regs``
     - ``ivm_job_seq``
     - ``ivm_desc_push_t``, ``ivm_desc_push_rsp_t``, ``ivm_cal_ctrl_t``
     - descriptor push, queue not full, calibration commit not yet taken and
       its enable, dropped in the cycle after ``cal_take``
   * - ``ivm_regs``
     - weight engine
     - shadow table, ``NUM_ANT`` words in the ``CAL_COEF`` layout, and its
       scale ``cal_shift`` (2 bits, Ivinghoe-MIMO Numerics Specification,
       section 15.1)
     - stable from the take until ``cal_loaded``
   * - ``ivm_job_seq``
     - ``ivm_chan_ingest``
     - ``ivm_task_req_t``, ``ivm_task_rsp_t``, ``ivm_abandon_t``
     - groups in dispatch order with the order start (section 5.4) and the
       calibration binding (section 5.7), abandoned slot
   * - ``ivm_chan_ingest``
     - weight engine
     - ``ivm_group_req_t``, ``ivm_buf_rd_req_t``, ``ivm_buf_release_t``
     - buffered groups, normalized row beats
   * - weight engine
     - ``ivm_weight_store``
     - ``ivm_ws_wr_t``, ``ivm_side_wr_t``
     - weight words, then the group's side entry with its calibration enable
       and commit count
   * - weight engine
     - ``ivm_regs``
     - ``ivm_engine_status_t``
     - engine status and counter events, and ``cal_loaded``, one cycle when the
       copy of a taken table is written into its calibration row
   * - ``ivm_job_seq``
     - ``ivm_regs``
     - ``ivm_seq_status_t``
     - queue and bank status, slot events, ``cal_take`` in the cycle of a take,
       the count of the last commit taken and the count of the bank in force
       on each stream
   * - ``ivm_weight_store``
     - ``ivm_job_seq``
     - ``ivm_group_done_t``
     - group accepted into a writing bank
   * - ``ivm_job_seq``
     - ``ivm_weight_store``
     - ``ivm_bank_ctrl_t``
     - bank state, slot and clear
   * - ``ivm_apply_array``
     - ``ivm_job_seq``
     - ``ivm_sym_req_t``, ``ivm_sym_rsp_t``, ``ivm_sym_end_t``
     - serving bank of a symbol, symbol completion
   * - ``ivm_apply_array``
     - ``ivm_weight_store``
     - ``ivm_ws_rd_req_t``, ``ivm_side_rd_req_t``
     - weight and side reads of the serving bank
   * - ``ivm_weight_store``
     - ``ivm_apply_array``
     - ``ivm_gain_sum_t``
     - gain and error sums and ``mixed`` flags of both banks, by stream lane
   * - ``ivm_regs``
     - ``ivm_axi_master``
     - ``ivm_axim_ctrl_t``, ``ivm_axim_status_t``
     - ring and status area set-up, consumer index, status count, errors
   * - ``ivm_axi_master``
     - ``ivm_job_seq``
     - ``ivm_desc_push_t``, ``ivm_bank_release_t``
     - fetched descriptors, bank freed after the status record
   * - ``ivm_job_seq``
     - ``ivm_axi_master``
     - ``ivm_desc_take_t``
     - outcome of every descriptor taken from the queue, in push order
   * - ``ivm_axi_master``
     - ``ivm_weight_store``
     - ``ivm_ws_rd_req_t``, ``ivm_side_rd_req_t``
     - weight and side reads of the bank being written out

The weight store accepts a weight or side write only into a writing bank
whose slot matches the write, so writes of an abandoned slot are dropped. An
accepted side write marks its group scheduled. For an unmuted group it adds
the gain and error of each active layer ``k`` (``k`` below the number of set
bits of ``own_mask``) to the bank's sums at the stream lane
``layer_map[u_k]`` of that layer, one cycle after the write. For each bank
and lane the store keeps the first own user that an unmuted side write
places on the lane, and sets ``mixed`` when a later write places another
user there. When a bank clear and a side write meet in one cycle, the clear
takes effect first and the write lands in the cleared bank. A clear also
drops the sums of a side write made in the cycle before it, which belong to
the slot that leaves the bank. The engine never writes a bank that a stream
can still read, so the single-port macros of a bank never see a read and a
write together.

In the weights-only build ``ivm_axi_master`` takes the place of the apply
array and reads a bank while the engine is still writing it. The master
withholds a read in any cycle in which the engine writes the same macro.
The master also watches ``group_done`` and the bank states. The queue does
not keep the destination address, so the master keeps its own copy of every
descriptor that it pushes and learns the fate of each from the take response
of the sequencer. Every descriptor that leaves the head of the queue,
accepted or rejected, is answered exactly once, one cycle after it is taken
and in push order. The response carries the outcome and the push count of
the descriptor modulo 32 (``seq``), which the master checks against its own
count. The outcomes are listed below, and a descriptor that fails several
checks of section 4.1 reports the first in this order.

.. list-table:: Take outcomes (``ivm_take_e``)
   :header-rows: 1

   * - Value
     - Name
     - Check of section 4.1 that failed
   * - 0
     - ``TAKE_ACCEPTED``
     - none
   * - 1
     - ``TAKE_FIELD``
     - group range, ``own_mask`` or a lane used twice
   * - 2
     - ``TAKE_SLOT_ORDER``
     - slot older than the last accepted one, that slot closed, or the slot
       held by a bank while not open
   * - 3
     - ``TAKE_GROUP_ORDER``
     - range not above the previous range of the open slot
   * - 4
     - ``TAKE_STARTED``
     - slot already started on a stream, or a later slot begun

In the inline build the take response is left unconnected and the register
map is unchanged. A rejection is logged as ``DESC_REJECT`` with its slot and
first group as before, and software finds the reason from the descriptor and
the checks of section 4.1. ``TAKE_STARTED`` never occurs in the weights-only
build, because no stream begins a slot there.

The weight engine reports the activity of its units on ``unit_active_o`` and
clocks each unit through its own clock gate, enabled by ``unit_clk_en_i``
with the unit indices ``ENG_*`` of ``ivm_pkg``. ``unit_active_o[u]`` is high
in every cycle at whose end unit ``u`` must be clocked, as listed below. An
enable may be high in more cycles than its activity without changing any
output, but never in fewer. Every gate is also open while ``rst_n`` is low.

.. list-table:: Engine unit activity
   :header-rows: 1

   * - Unit
     - Active while
   * - ``ENG_VEC``
     - a phase owns the vector engine, or an operation is in its pipe
   * - ``ENG_LOAD``, ``ENG_GRAM``
     - the unit owns the vector engine
   * - ``ENG_ORTH``, ``ENG_PROJ``
     - the unit owns the vector engine or has not yet finished its group,
       which never happens for a group with an empty nulling set
   * - ``ENG_SOLVE``
     - Gram entries are sent, a group waits for or runs its solve, for three
       cycles after a solve ends, and while ``ENG_CHOL`` is active
   * - ``ENG_CHOL``
     - the Cholesky factorization has work or operations in flight. Its gate
       sits inside the solve, behind the solve gate
