# ============================================================================
# apply_tb.py
# Apply array testbench with sequencer and weight store stand-ins
# ============================================================================

import random
from collections import Counter, deque
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from common.packed import CTRL, ERR_EVT, SIDE_RD_RSP, SYM_END, SYM_REQ, SYM_RSP, Array, Layout
from model.apply import (DL, UL, NUM_LANE, SYMBOL_START, Answer,
                         ApplyModel, BankImage, InBeat, random_entry, saturation_counts)

CLK_PERIOD_PS = 2713
CLK_HIGH_PS   = 1356

WS_READ_LATENCY = 2
WS_WORD_W       = 384
DIR_NAME        = {DL: "downlink", UL: "uplink"}

# Read data driven while no response is due, so that a design sampling it
# without valid sees garbage
IDLE_DATA = int("5A" * (WS_WORD_W // 8), 16)

# Gain and error sums that reach the SINR clamps and the no-estimate code; None
# draws random sums
SUM_PAIRS = [(0xFFFFFFFF, 1), (1, 0xFFFFFFFF), (0, 12345), (12345, 0), (1, 1),
             None, None, None, None, None]

# Share of lanes that the bank marks as carrying two users
MIXED_RATE = 0.2
MIXED_SEED = 7919

# ----------------------------------------------------------------------------
# Struct layouts of the apply array boundary
# ----------------------------------------------------------------------------

WS_RD_REQ = Layout("ivm_ws_rd_req_t", [
    ("valid",   1),
    ("bank",    1),
    ("dir",     1),
    ("group",   7),
    ("layer",   4),
    ("quarter", 2),
])

WS_RD_RSP = Layout("ivm_ws_rd_rsp_t", [
    ("valid", 1),
    ("data",  WS_WORD_W),
])

SIDE_RD_REQ = Layout("ivm_side_rd_req_t", [
    ("valid", 1),
    ("bank",  1),
    ("group", 7),
])


GAIN_SUM = Layout("ivm_gain_sum_t", [
    ("gain_sum",  Array(32, 16)),
    ("error_sum", Array(32, 16)),
    ("mixed",     16),
])

APPLY_STATUS = Layout("ivm_apply_status_t", [
    ("err",        ERR_EVT),
    ("sat_ant",    8),
    ("sat_layer",  16),
    ("sinr_valid", 1),
    ("sinr",       Array(8, 16)),
])


def pack_lanes(re, im):
    word = 0
    for lane in range(len(re)):
        word |= ((int(re[lane]) & 0xFFFF) | (int(im[lane]) & 0xFFFF) << 16) << (32 * lane)
    return word


def unpack_lanes(word, count):
    re = np.zeros(count, dtype=np.int64)
    im = np.zeros(count, dtype=np.int64)
    for lane in range(count):
        value = word >> (32 * lane)
        re[lane] = (value & 0xFFFF) - ((value & 0x8000) << 1)
        im[lane] = (value >> 16 & 0xFFFF) - ((value >> 16 & 0x8000) << 1)
    return re, im


@dataclass
class Item:
    """A beat in the stimulus queue of one stream, with its idle cycles before."""

    beat: InBeat
    data: list
    hold: int = 0


# ----------------------------------------------------------------------------
# Output port with random backpressure
# ----------------------------------------------------------------------------

class ReadyPattern:
    """Bursty ready: stays in its state for a random run, ``rate`` of the time on."""

    def __init__(self, rng, rate=1.0, run=6):
        self.rng = rng
        self.rate = rate
        self.run = run
        self.state = True
        self.left = 0

    def step(self):
        if self.rate >= 1.0:
            return True
        if self.rate <= 0.0:
            return False
        if self.left <= 0:
            self.state = self.rng.random() < self.rate
            self.left = self.rng.randint(1, self.run)
        self.left -= 1
        return self.state


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class ApplyBench:
    def __init__(self, dut, seed=1, watchdog=0, group_active=4):
        self.dut = dut
        self.log = dut._log
        self.ports = len(dut.s_ant_tvalid)
        self.num_ant = 8 * self.ports
        self.columns = len(dut.column_enable_o)
        self.num_layer = 16 if self.num_ant == 64 else 4
        self.quarters = self.num_ant // 16
        self.rng = np.random.default_rng(seed)
        self.random = random.Random(seed)
        # Shared-lane flags draw from their own generator, which leaves the
        # other stimulus of a seed unchanged
        self.mixed_random = random.Random(seed + MIXED_SEED)
        self.watchdog = watchdog
        self.group_active = group_active
        self.cycle = 0

        # stimulus knobs
        self.layer_gap = 0.0
        self.ant_gap = 0.0
        self.max_gap = 3
        self.ant_skew = 0
        self.sym_ready = 1.0
        self.sym_latency = (1, 1)
        self.ant_ready = [ReadyPattern(self.random) for _ in range(self.ports)]
        self.layer_ready = ReadyPattern(self.random)

        self.banks = [BankImage(), BankImage()]
        self.new_epoch()
        self.running = False
        self.enables = []
        self.violations = []

    # ---- setup -------------------------------------------------------------

    def new_epoch(self):
        """Fresh model and observations, as after a reset."""
        self.model = ApplyModel(self.num_ant, self.banks)
        self.queues = {DL: deque(), UL: deque()}
        self.pending_hold = {DL: 0, UL: 0}
        self.dl_item = None
        self.dl_wait = None
        self.ul_item = None
        self.ul_wait = [0] * self.ports
        self.ul_valid = 0
        self.in_cycles = {DL: [], UL: []}
        self.ant_out = [[] for _ in range(self.ports)]
        self.layer_out = []
        self.ant_hold = [None] * self.ports
        self.layer_hold = None
        self.sym_reqs = {DL: [], UL: []}
        self.sym_ends = {DL: [], UL: []}
        self.sym_rsp_due = {}
        self.last_answer = 0
        self.sym_ready_now = 0
        self.ws_reads = []
        self.side_reads = []
        self.ws_due = {}
        self.side_due = {}
        self.errors = []
        self.sat_ant = [[] for _ in range(8)]
        self.sat_layer = [[] for _ in range(NUM_LANE)]
        self.sinr_reports = []

    def fill_bank(self, bank, groups, layers, dl_exp=(-6, 2), ul_exp=(-6, 2), muted=(),
                  extreme=0.0):
        """Random entries for ``groups``; ``layers`` is a count or a (low, high) range."""
        image = self.banks[bank]
        for group in groups:
            count = layers if isinstance(layers, int) else self.random.randint(*layers)
            users = self.random.sample(range(self.num_layer), count)
            own_mask = sum(1 << user for user in users)
            layer_map = [int(lane) for lane in self.rng.permutation(NUM_LANE)]
            exponents = []
            for low_high in (dl_exp, ul_exp):
                if self.random.random() < extreme:
                    exponents.append(self.random.choice([-128, -40, 11, 12, 30, 127]))
                else:
                    exponents.append(self.random.randint(*low_high))
            image.groups[group] = random_entry(self.rng, self.num_ant, own_mask, layer_map,
                                               exponents[0], exponents[1],
                                               muted=group in muted)
        image.gain_sum = []
        image.error_sum = []
        for _ in range(NUM_LANE):
            pair = self.random.choice(SUM_PAIRS)
            if pair is None:
                pair = (self.random.getrandbits(self.random.choice([12, 24, 32])),
                        self.random.getrandbits(self.random.choice([12, 24, 32])))
            image.gain_sum.append(pair[0])
            image.error_sum.append(pair[1])
        image.mixed = [self.mixed_random.random() < MIXED_RATE for _ in range(NUM_LANE)]

    def ctrl_word(self):
        return CTRL.pack(enable=1, num_group_active=self.group_active,
                         watchdog_limit=self.watchdog)

    def gain_word(self):
        pair = 0
        for index, image in enumerate(self.banks):
            mixed = sum(1 << lane for lane, flag in enumerate(image.mixed) if flag)
            word = GAIN_SUM.pack(gain_sum=image.gain_sum, error_sum=image.error_sum,
                                 mixed=mixed)
            pair |= word << (GAIN_SUM.width * index)
        return pair

    def apply_settings(self):
        self.dut.ctrl_i.value = self.ctrl_word()
        self.dut.gain_sum_i.value = self.gain_word()

    # ---- stimulus ----------------------------------------------------------

    def _beat(self, direction, slot, position, amplitude, answer):
        width = NUM_LANE if direction == DL else self.num_ant
        re = self.rng.integers(-amplitude - 1, amplitude + 1, size=width)
        im = self.rng.integers(-amplitude - 1, amplitude + 1, size=width)
        user = slot | (SYMBOL_START if position == 0 else 0)
        count = 1 if direction == DL else self.ports
        return InBeat(re, im, [user] * count, [0] * count,
                      answer=answer if position == 0 else None)

    def _item(self, direction, beat, hold):
        if direction == DL:
            data = [pack_lanes(beat.re, beat.im)]
        else:
            data = [pack_lanes(beat.re[8 * p:8 * p + 8], beat.im[8 * p:8 * p + 8])
                    for p in range(self.ports)]
        return Item(beat, data, hold)

    def send(self, direction, slot, answer=None, amplitude=None, early=None, missing=None,
             cut=None, stall=None, truncate=None, mismatch=(), samples=None, hold=0):
        """Queue one symbol and run it through the model.

        early      tlast on this position
        missing    no tlast on the last position, then this many extra beats
        cut        only this many beats, no tlast (the next symbol start ends it)
        stall      (position, cycles) of idle input before that position
        truncate   only this many beats, no tlast, then silence past the watchdog
        mismatch   (position, kind) with kind "user", "last" or "early"
        samples    (re, im) arrays of beats by lanes or antennas instead of random ones
        hold       idle input cycles before every beat, to pace the stream
        """
        answer = answer or Answer()
        if amplitude is None:
            amplitude = self.random.choice([32767, 32767, 12000, 3000])
        length = self.model[direction].symbol_length(self.group_active)
        count = length
        if early is not None:
            count = early + 1
        if cut is not None:
            count = cut
        if truncate is not None:
            count = truncate
        if missing is not None:
            count = length + missing
        mismatches = dict(mismatch)
        stream = self.model[direction]
        for position in range(count):
            beat = self._beat(direction, slot, position, amplitude, answer)
            if samples is not None:
                beat.re = np.array(samples[0][position], dtype=np.int64)
                beat.im = np.array(samples[1][position], dtype=np.int64)
            end = position == count - 1 and cut is None and truncate is None and missing is None
            if early is not None and position == early:
                end = True
            beat.last = [int(end)] * len(beat.last)
            if missing and position == count - 1:
                beat.last = [1] * len(beat.last)
            kind = mismatches.get(position)
            if kind is not None:
                other = self.random.randrange(1, self.ports)
                if kind == "user":
                    beat.user[other] ^= 1 << self.random.randrange(8)
                elif kind == "last":
                    beat.last[other] ^= 1
                elif kind == "early":
                    beat.last = [1] * len(beat.last)
                    beat.user[other] ^= 1 << self.random.randrange(8)
            idle = max(self.pending_hold[direction], hold)
            self.pending_hold[direction] = 0
            if stall is not None and position == stall[0]:
                idle = max(idle, stall[1])
            if self.watchdog and idle >= self.watchdog:
                stream.expire()
            stream.feed(beat, self.group_active)
            self.queues[direction].append(self._item(direction, beat, idle))
        if truncate is not None:
            self.pending_hold[direction] = self.watchdog + 24

    def finish_stimulus(self):
        """A stream left inside a symbol waits for its watchdog."""
        for direction in (DL, UL):
            if self.model[direction].open:
                assert self.watchdog, f"{DIR_NAME[direction]} symbol left open without watchdog"
                self.model[direction].expire()

    # ---- clock loop --------------------------------------------------------

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.apply_settings()
        self._idle_inputs()
        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, period_high=CLK_HIGH_PS,
                                unit="ps").start(start_high=False))
        # the first edges may come before the reset has been evaluated
        await RisingEdge(dut.clk)
        for _ in range(4):
            await FallingEdge(dut.clk)
            self._check_quiet("during reset")
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.running = True
        cocotb.start_soon(self._loop())

    def _idle_inputs(self):
        dut = self.dut
        dut.s_layer_tvalid.value = 0
        dut.s_layer_tdata.value = 0
        dut.s_layer_tuser.value = 0
        dut.s_layer_tlast.value = 0
        dut.s_ant_tvalid.value = 0
        dut.s_ant_tdata.value = 0
        dut.s_ant_tuser.value = 0
        dut.s_ant_tlast.value = 0
        dut.m_layer_tready.value = 0
        dut.m_ant_tready.value = 0
        dut.sym_rsp_i.value = 0
        dut.ws_rd_rsp_i.value = IDLE_DATA
        dut.side_rd_rsp_i.value = 0

    def _check_quiet(self, when):
        dut = self.dut
        if int(dut.s_layer_tready.value) or int(dut.s_ant_tready.value):
            self.violations.append(f"tready high {when}")
        if int(dut.m_layer_tvalid.value) or int(dut.m_ant_tvalid.value):
            self.violations.append(f"tvalid high {when}")

    async def reset(self, cycles=5, offset_ps=700):
        """Core reset in mid-traffic. Observations so far must be a prefix of the
        expectation, then everything restarts."""
        dut = self.dut
        await RisingEdge(dut.clk)
        await Timer(offset_ps, unit="ps")
        self.running = False
        dut.rst_n.value = 0
        self.log.info(f"core reset at cycle {self.cycle}")
        self.check_prefix()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self._check_quiet("during reset")
            await RisingEdge(dut.clk)
            self._idle_inputs()
        dut.rst_n.value = 1
        self.new_epoch()
        # A symbol start offered in the first cycle after the release is not taken
        self._offer_start_probe()
        await FallingEdge(dut.clk)
        self._check_quiet("in the first cycle after reset")
        await RisingEdge(dut.clk)
        self._idle_inputs()
        self.running = True
        cocotb.start_soon(self._loop())

    def _offer_start_probe(self):
        dut = self.dut
        dut.s_layer_tvalid.value = 1
        dut.s_layer_tuser.value = SYMBOL_START
        dut.s_layer_tlast.value = 1
        dut.s_ant_tvalid.value = (1 << self.ports) - 1
        dut.s_ant_tuser.value = sum(SYMBOL_START << (16 * p) for p in range(self.ports))
        dut.s_ant_tlast.value = (1 << self.ports) - 1

    async def _loop(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            if not self.running:
                return
            self.cycle += 1
            self._drive()
            await FallingEdge(dut.clk)
            if not self.running:
                return
            self._sample()

    # ---- drive -------------------------------------------------------------

    def _gap(self, rate):
        if rate and self.random.random() < rate:
            return self.random.randint(1, self.max_gap)
        return 0

    def _hold(self, item, rate, skew=0):
        """Idle cycles before an item. A planned stall is kept exact, so that one
        just under the watchdog limit stays under it."""
        if item.hold:
            return item.hold
        return self._gap(rate) + skew

    def _drive(self):
        dut = self.dut
        cycle = self.cycle

        # sequencer and weight store answers
        answer = self.sym_rsp_due.pop(cycle, None)
        self.sym_ready_now = int(self.random.random() < self.sym_ready)
        if answer is None:
            dut.sym_rsp_i.value = SYM_RSP.pack(ready=self.sym_ready_now)
        else:
            dut.sym_rsp_i.value = SYM_RSP.pack(ready=self.sym_ready_now, valid=1,
                                               bank_valid=int(answer.bank_valid),
                                               bank=answer.bank, stale=int(answer.stale))
        word = self.ws_due.pop(cycle, None)
        dut.ws_rd_rsp_i.value = IDLE_DATA if word is None else (1 << WS_WORD_W) | word
        side = self.side_due.pop(cycle, None)
        dut.side_rd_rsp_i.value = 0 if side is None else side

        # downlink source
        if self.dl_item is None and self.queues[DL]:
            if self.dl_wait is None:
                self.dl_wait = self._hold(self.queues[DL][0], self.layer_gap)
            if self.dl_wait > 0:
                self.dl_wait -= 1
            else:
                self.dl_item = self.queues[DL].popleft()
                self.dl_wait = None
        if self.dl_item is None:
            dut.s_layer_tvalid.value = 0
        else:
            beat = self.dl_item.beat
            dut.s_layer_tvalid.value = 1
            dut.s_layer_tdata.value = self.dl_item.data[0]
            dut.s_layer_tuser.value = beat.user[0]
            dut.s_layer_tlast.value = beat.last[0]

        # uplink source, ports released one by one
        if self.ul_item is None and self.queues[UL]:
            self.ul_item = self.queues[UL].popleft()
            for port in range(self.ports):
                skew = self.random.randint(0, self.ant_skew) if self.ul_item.beat.start else 0
                self.ul_wait[port] = self._hold(self.ul_item, self.ant_gap, skew)
        valid = 0
        if self.ul_item is not None:
            for port in range(self.ports):
                if self.ul_wait[port] > 0:
                    self.ul_wait[port] -= 1
                else:
                    valid |= 1 << port
        dut.s_ant_tvalid.value = valid
        if valid:
            item = self.ul_item
            dut.s_ant_tdata.value = sum(word << (256 * port)
                                        for port, word in enumerate(item.data))
            dut.s_ant_tuser.value = sum(user << (16 * port)
                                        for port, user in enumerate(item.beat.user))
            dut.s_ant_tlast.value = sum(last << port for port, last in enumerate(item.beat.last))
        self.ul_valid = valid

        # output ready
        ready = 0
        for port in range(self.ports):
            if self.ant_ready[port].step():
                ready |= 1 << port
        dut.m_ant_tready.value = ready
        dut.m_layer_tready.value = int(self.layer_ready.step())

    # ---- sample ------------------------------------------------------------

    def _sample(self):
        dut = self.dut
        cycle = self.cycle
        all_ports = (1 << self.ports) - 1

        # input handshakes
        if self.dl_item is not None and int(dut.s_layer_tready.value):
            self.in_cycles[DL].append(cycle)
            self.dl_item = None
        ready = int(dut.s_ant_tready.value)
        if ready not in (0, all_ports):
            self.violations.append(f"cycle {cycle}: s_ant_tready {ready:#x} not in lockstep")
        taken = ready & self.ul_valid
        if taken:
            if taken != all_ports:
                self.violations.append(f"cycle {cycle}: partial s_ant transfer {taken:#x}")
            self.in_cycles[UL].append(cycle)
            self.ul_item = None

        # outputs
        self._sample_ant(cycle)
        self._sample_layer(cycle)

        # sequencer
        req = int(dut.sym_req_o.value)
        if req >> (SYM_REQ.width - 1) and self.sym_ready_now:
            fields = SYM_REQ.unpack(req)
            self._symbol_request(cycle, fields["dir"], fields["slot"])
        end = int(dut.sym_end_o.value)
        if end >> (SYM_END.width - 1):
            self.sym_ends[end & 1].append(cycle)

        # weight store
        req = int(dut.ws_rd_req_o.value)
        if req >> (WS_RD_REQ.width - 1):
            self._weight_read(cycle, WS_RD_REQ.unpack(req))
        req = int(dut.side_rd_req_o.value)
        if req >> (SIDE_RD_REQ.width - 1):
            self._side_read(cycle, SIDE_RD_REQ.unpack(req))

        # status and power
        status = int(dut.status_o.value)
        if status:
            self._status(cycle, status)
        self.enables.append(int(dut.column_enable_o.value))

    def _sample_ant(self, cycle):
        dut = self.dut
        valid = int(dut.m_ant_tvalid.value)
        if not valid and not any(self.ant_hold):
            return
        ready = int(dut.m_ant_tready.value)
        data = int(dut.m_ant_tdata.value)
        user = int(dut.m_ant_tuser.value)
        last = int(dut.m_ant_tlast.value)
        for port in range(self.ports):
            beat = None
            if valid >> port & 1:
                beat = (data >> (256 * port) & ((1 << 256) - 1), user >> (16 * port) & 0xFFFF,
                        last >> port & 1)
            held = self.ant_hold[port]
            if held is not None and beat != held:
                self.violations.append(f"cycle {cycle}: m_ant[{port}] changed while stalled")
            self.ant_hold[port] = None
            if beat is None:
                continue
            if ready >> port & 1:
                self.ant_out[port].append((cycle,) + beat)
            else:
                self.ant_hold[port] = beat

    def _sample_layer(self, cycle):
        dut = self.dut
        valid = int(dut.m_layer_tvalid.value)
        if not valid and self.layer_hold is None:
            return
        beat = None
        if valid:
            beat = (int(dut.m_layer_tdata.value), int(dut.m_layer_tuser.value),
                    int(dut.m_layer_tlast.value))
        if self.layer_hold is not None and beat != self.layer_hold:
            self.violations.append(f"cycle {cycle}: m_layer changed while stalled")
        self.layer_hold = None
        if beat is None:
            return
        if int(dut.m_layer_tready.value):
            self.layer_out.append((cycle,) + beat)
        else:
            self.layer_hold = beat

    def _symbol_request(self, cycle, direction, slot):
        index = len(self.sym_reqs[direction])
        self.sym_reqs[direction].append((cycle, slot))
        symbols = self.model[direction].symbols
        if index >= len(symbols):
            self.violations.append(f"cycle {cycle}: unexpected {DIR_NAME[direction]} "
                                   f"symbol request, slot {slot}")
            answer = Answer(bank_valid=False)
        else:
            answer = symbols[index].answer
            if symbols[index].slot != slot:
                self.violations.append(f"cycle {cycle}: {DIR_NAME[direction]} symbol {index} "
                                       f"requested slot {slot}, expected {symbols[index].slot}")
        due = max(cycle + self.random.randint(*self.sym_latency), self.last_answer + 1)
        self.last_answer = due
        self.sym_rsp_due[due] = answer

    def _weight_read(self, cycle, req):
        key = (req["bank"], req["dir"], req["group"], req["layer"], req["quarter"])
        self.ws_reads.append((cycle,) + key)
        entry = self.banks[req["bank"]].entry(req["group"])
        if entry is None or not entry.computed or req["layer"] >= len(entry.users) \
                or req["quarter"] >= self.quarters:
            self.violations.append(f"cycle {cycle}: weight read of a word that no computed "
                                   f"group holds {key}")
            word = self.random.getrandbits(WS_WORD_W)
        else:
            word = entry.word(req["dir"], req["layer"], req["quarter"])
        self.ws_due[cycle + WS_READ_LATENCY] = word

    def _side_read(self, cycle, req):
        self.side_reads.append((cycle, req["bank"], req["group"]))
        entry = self.banks[req["bank"]].entry(req["group"])
        if entry is None:
            # unscheduled: the side fields carry noise that must be ignored
            side = dict(muted=0, own_mask=self.random.getrandbits(self.num_layer) | 1,
                        layer_map=list(range(16)), dl_exp=3, ul_exp=[3] * 16)
            word = SIDE_RD_RSP.pack(valid=1, scheduled=0, side=side)
        else:
            # One uplink exponent for every layer, or a list of one per layer
            if np.ndim(entry.ul_exp) == 0:
                ul_exp = [entry.ul_exp & 0xFF] * 16
            else:
                ul_exp = [int(value) & 0xFF for value in entry.ul_exp]
                ul_exp += [0] * (16 - len(ul_exp))
            side = dict(muted=int(entry.muted), own_mask=entry.own_mask,
                        layer_map=entry.layer_map, dl_exp=entry.dl_exp & 0xFF,
                        ul_exp=ul_exp, collapsed=entry.collapsed, rank=entry.rank)
            word = SIDE_RD_RSP.pack(valid=1, scheduled=1, side=side)
        self.side_due[cycle + WS_READ_LATENCY] = word

    def _status(self, cycle, word):
        status = APPLY_STATUS.unpack(word)
        err = status["err"]
        if err["valid"]:
            self.errors.append((cycle, err["code"], err["slot"], err["group"]))
        for port in range(8):
            if status["sat_ant"] >> port & 1:
                self.sat_ant[port].append(cycle)
        for lane in range(NUM_LANE):
            if status["sat_layer"] >> lane & 1:
                self.sat_layer[lane].append(cycle)
        if status["sinr_valid"]:
            self.sinr_reports.append((cycle, list(status["sinr"])))

    # ---- waiting -----------------------------------------------------------

    def expected_beats(self, direction):
        return len(self.model[direction].outputs)

    def done(self):
        return (not self.queues[DL] and not self.queues[UL] and self.dl_item is None
                and self.ul_item is None
                and all(len(port) >= self.expected_beats(DL) for port in self.ant_out)
                and len(self.layer_out) >= self.expected_beats(UL))

    async def wait_done(self, limit=100000, settle=200):
        self.finish_stimulus()
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.done():
                break
        else:
            raise AssertionError(
                f"timeout: downlink {min(len(p) for p in self.ant_out)} of "
                f"{self.expected_beats(DL)} beats, uplink {len(self.layer_out)} of "
                f"{self.expected_beats(UL)}, queues {len(self.queues[DL])} "
                f"{len(self.queues[UL])}")
        for _ in range(settle):
            await RisingEdge(self.dut.clk)

    async def wait_quiet(self, cycles=100):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    # ---- checks ------------------------------------------------------------

    def _compare_ant(self, port, index, observed, expected):
        cycle, data, user, last = observed
        re, im = unpack_lanes(data, 8)
        lanes = slice(8 * port, 8 * port + 8)
        where = (f"downlink symbol {expected.symbol} subcarrier {expected.position} "
                 f"port {port} (beat {index}, cycle {cycle})")
        if user != expected.user or last != int(expected.last):
            raise AssertionError(f"{where}: tuser {user:#x} tlast {last}, expected "
                                 f"{expected.user:#x} {int(expected.last)}")
        if not (np.array_equal(re, expected.re[lanes]) and np.array_equal(im, expected.im[lanes])):
            raise AssertionError(f"{where}: got {list(re)} {list(im)}, expected "
                                 f"{list(expected.re[lanes])} {list(expected.im[lanes])}")

    def _compare_layer(self, index, observed, expected):
        cycle, data, user, last = observed
        re, im = unpack_lanes(data, NUM_LANE)
        where = (f"uplink symbol {expected.symbol} subcarrier {expected.position} "
                 f"(beat {index}, cycle {cycle})")
        sinr = 0
        if expected.sinr is not None:
            for lane, code in enumerate(expected.sinr):
                sinr |= code << (8 * lane)
        expected_user = expected.user | sinr << 16
        if user != expected_user or last != int(expected.last):
            raise AssertionError(f"{where}: tuser {user:#x} tlast {last}, expected "
                                 f"{expected_user:#x} {int(expected.last)}")
        if not (np.array_equal(re, expected.re) and np.array_equal(im, expected.im)):
            raise AssertionError(f"{where}: got {list(re)} {list(im)}, expected "
                                 f"{list(expected.re)} {list(expected.im)}")

    def check_prefix(self):
        """Every beat seen so far is the next expected one."""
        expected = self.model[DL].outputs
        for port in range(self.ports):
            assert len(self.ant_out[port]) <= len(expected), f"extra beats on m_ant[{port}]"
            for index, observed in enumerate(self.ant_out[port]):
                self._compare_ant(port, index, observed, expected[index])
        expected = self.model[UL].outputs
        assert len(self.layer_out) <= len(expected), "extra beats on m_layer"
        for index, observed in enumerate(self.layer_out):
            self._compare_layer(index, observed, expected[index])
        assert not self.violations, "\n".join(self.violations[:10])

    def check_streams(self):
        for port in range(self.ports):
            assert len(self.ant_out[port]) == self.expected_beats(DL), \
                f"m_ant[{port}]: {len(self.ant_out[port])} beats, " \
                f"expected {self.expected_beats(DL)}"
        assert len(self.layer_out) == self.expected_beats(UL), \
            f"m_layer: {len(self.layer_out)} beats, expected {self.expected_beats(UL)}"
        self.check_prefix()

    def check_errors(self, slots=None):
        """Error events per stream in order; ``slots`` maps a direction to its slots."""
        observed = [event[1:] for event in self.errors]
        expected = {d: [(e.code, e.slot, e.group) for e in self.model[d].errors]
                    for d in (DL, UL)}
        assert Counter(observed) == Counter(expected[DL] + expected[UL]), \
            f"errors {observed}, expected {expected[DL]} and {expected[UL]}"
        if slots:
            for direction in (DL, UL):
                mine = [event for event in observed if event[1] in slots[direction]]
                assert mine == expected[direction], \
                    f"{DIR_NAME[direction]} error order {mine}, expected {expected[direction]}"

    def check_saturation(self):
        dl_beats = self.model[DL].outputs
        counts = saturation_counts(dl_beats, self.ports)
        for port in range(self.ports):
            assert len(self.sat_ant[port]) == counts[port], \
                f"sat_ant[{port}]: {len(self.sat_ant[port])} pulses, expected {counts[port]}"
            leaving = [self.ant_out[port][i][0] for i, beat in enumerate(dl_beats)
                       if beat.saturated[port]]
            for pulse, leave in zip(self.sat_ant[port], leaving):
                assert pulse <= leave, f"sat_ant[{port}] pulse at {pulse} after the beat " \
                                       f"left at {leave}"
        for port in range(self.ports, 8):
            assert not self.sat_ant[port], f"sat_ant[{port}] above the port count"
        ul_beats = self.model[UL].outputs
        counts = saturation_counts(ul_beats, NUM_LANE)
        for lane in range(NUM_LANE):
            assert len(self.sat_layer[lane]) == counts[lane], \
                f"sat_layer[{lane}]: {len(self.sat_layer[lane])} pulses, expected {counts[lane]}"
            leaving = [self.layer_out[i][0] for i, beat in enumerate(ul_beats)
                       if beat.saturated[lane]]
            for pulse, leave in zip(self.sat_layer[lane], leaving):
                assert pulse <= leave, f"sat_layer[{lane}] pulse at {pulse} after the beat " \
                                       f"left at {leave}"
        return sum(len(p) for p in self.sat_ant), sum(len(p) for p in self.sat_layer)

    def check_sinr(self):
        symbols = self.model[UL].symbols
        expected = [record.sinr for record in symbols]
        reported = [codes for _, codes in self.sinr_reports]
        assert reported == expected, f"SINR status {reported}, expected {expected}"
        last_beats = [beat for beat in self.layer_out if beat[3]]
        for (pulse, _), beat in zip(self.sinr_reports, last_beats):
            assert pulse <= beat[0], f"SINR pulse at {pulse} after its tlast left at {beat[0]}"

    def check_symbols(self):
        for direction in (DL, UL):
            symbols = self.model[direction].symbols
            requests = self.sym_reqs[direction]
            ends = self.sym_ends[direction]
            name = DIR_NAME[direction]
            assert [slot for _, slot in requests] == [s.slot for s in symbols], \
                f"{name} symbol requests {[slot for _, slot in requests]}, " \
                f"expected {[s.slot for s in symbols]}"
            assert len(ends) == len(symbols), \
                f"{name}: {len(ends)} symbol ends for {len(symbols)} symbols"
            for index in range(1, len(symbols)):
                assert requests[index][0] > ends[index - 1], \
                    f"{name} symbol {index} requested at {requests[index][0]} before the " \
                    f"previous end at {ends[index - 1]}"
            if direction == DL:
                leaves = [min(self.ant_out[p][i][0] for p in range(self.ports))
                          for i, beat in enumerate(self.model[DL].outputs) if beat.last]
            else:
                leaves = [self.layer_out[i][0]
                          for i, beat in enumerate(self.model[UL].outputs) if beat.last]
            for index, (end, leave) in enumerate(zip(ends, leaves)):
                assert end <= leave + 1, \
                    f"{name} symbol {index} end at {end}, its tlast left at {leave}"

    def check_reads(self):
        """Weight reads in order per direction, side reads as a multiset."""
        assert not self.violations, "\n".join(self.violations[:10])
        for direction in (DL, UL):
            name = DIR_NAME[direction]
            reads = [read for read in self.ws_reads if read[2] == direction]
            observed = [read[1:] for read in reads]
            symbols = self.model[direction].symbols
            expected = [read for record in symbols for read in record.reads]
            if observed != expected:
                index = next((i for i, (a, b) in enumerate(zip(observed, expected)) if a != b),
                             min(len(observed), len(expected)))
                raise AssertionError(f"{name} weight reads: {len(observed)} seen, "
                                     f"{len(expected)} expected, first difference at {index}")

            # a symbol ends after the last weight read of that symbol
            count = 0
            for index, record in enumerate(symbols):
                count += len(record.reads)
                if record.reads:
                    assert self.sym_ends[direction][index] > reads[count - 1][0], \
                        f"{name} symbol {index} ended before its last weight read"
        expected = Counter(read for d in (DL, UL) for record in self.model[d].symbols
                           for read in record.side_reads)
        observed = Counter((bank, group) for _, bank, group in self.side_reads)
        assert observed == expected, \
            f"side reads {sorted(observed.items())}, expected {sorted(expected.items())}"

    def check_all(self, slots=None):
        self.check_streams()
        self.check_errors(slots)
        sat = self.check_saturation()
        self.check_sinr()
        self.check_symbols()
        self.check_reads()
        return sat

    # ---- measurements ------------------------------------------------------

    def spacing(self, direction):
        """Mean output beat spacing inside each symbol."""
        if direction == DL:
            cycles = [beat[0] for beat in self.ant_out[0]]
        else:
            cycles = [beat[0] for beat in self.layer_out]
        result = []
        start = 0
        for record in self.model[direction].symbols:
            chunk = cycles[start:start + record.length]
            result.append((chunk[-1] - chunk[0]) / (record.length - 1))
            start += record.length
        return result

    def last_beats(self, direction):
        if direction == DL:
            return [beat[0] for beat in self.ant_out[0] if beat[3]]
        return [beat[0] for beat in self.layer_out if beat[3]]

    def duty(self, first, last):
        window = self.enables[first - 1:last]
        return [sum(value >> column & 1 for value in window) / len(window)
                for column in range(self.columns)], len(window)
