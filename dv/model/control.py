# ============================================================================
# control.py
# Transaction model of the control plane
# ============================================================================

"""Control plane of Ivinghoe-MIMO as specified in the Interface Specification,
sections 3 to 5 and 8.

The model is driven by transactions in the order in which the design sees
them. Every method settles the descriptor queue before it returns, so the
model shows the state that the design reaches once it is idle.
"""

from collections import deque
from dataclasses import dataclass, field

from .numerics import Calibration, cal_in_range

DL = 0
UL = 1
DIRECTIONS = (DL, UL)
DIR_NAME = {DL: "downlink", UL: "uplink"}

FREE = 0
WRITING = 1
COMPLETE = 2
STATE_NAME = {FREE: "free", WRITING: "writing", COMPLETE: "complete"}

SLOT_MOD = 256
QUEUE_DEPTH = 16

# Slot record window around the newest slot that a stream has begun
WINDOW_BEHIND = 63
WINDOW_AHEAD  = 64

# Abandoned slots that the ingest remembers, and how far behind its newest slot
INGEST_REMEMBERED = 4
INGEST_REACH      = 64

# SLOT_TIMEOUT: 32 slot periods of 184,320 core cycles
SLOT_TIMEOUT_RESET = 0x005A_0000
SLOT_TIMEOUT_MASK  = 0x0FFF_FFFF

# Error codes
ERR_LATE_JOB        = 1
ERR_DESC_REJECT     = 2
ERR_QUEUE_FULL      = 3
ERR_GROUP_MALFORMED = 4
ERR_GROUP_ORDER     = 5
ERR_SYMBOL_LENGTH   = 6
ERR_PORT_MISMATCH   = 7
ERR_STALE_SLOT      = 8
ERR_SYMBOL_COUNT    = 9
ERR_WATCHDOG        = 10
ERR_AXI             = 11
ERR_CAL_RANGE       = 12
ERR_CAL_PENDING     = 13

ERR_NAME = {
    ERR_LATE_JOB: "LATE_JOB", ERR_DESC_REJECT: "DESC_REJECT", ERR_QUEUE_FULL: "QUEUE_FULL",
    ERR_GROUP_MALFORMED: "GROUP_MALFORMED", ERR_GROUP_ORDER: "GROUP_ORDER",
    ERR_SYMBOL_LENGTH: "SYMBOL_LENGTH", ERR_PORT_MISMATCH: "PORT_MISMATCH",
    ERR_STALE_SLOT: "STALE_SLOT", ERR_SYMBOL_COUNT: "SYMBOL_COUNT",
    ERR_WATCHDOG: "WATCHDOG", ERR_AXI: "AXI", ERR_CAL_RANGE: "CAL_RANGE",
    ERR_CAL_PENDING: "CAL_PENDING",
}

# Take responses of the sequencer (ivm_take_e), one per descriptor popped
TAKE_ACCEPTED    = 0
TAKE_FIELD       = 1
TAKE_SLOT_ORDER  = 2
TAKE_GROUP_ORDER = 3
TAKE_STARTED     = 4
TAKE_DISCARDED   = 5

TAKE_OF_REASON = {
    "first group above last group": TAKE_FIELD,
    "last group beyond NUM_GROUP": TAKE_FIELD,
    "empty own mask": TAKE_FIELD,
    "own mask above NUM_LAYER": TAKE_FIELD,
    "two users on one lane": TAKE_FIELD,
    "slot older than the previous descriptor": TAKE_SLOT_ORDER,
    "slot of the previous descriptor already closed": TAKE_SLOT_ORDER,
    "slot still held by a bank": TAKE_SLOT_ORDER,
    "range not above the previous range of the slot": TAKE_GROUP_ORDER,
    "slot already started": TAKE_STARTED,
}

# Interrupt bits
IRQ_ERROR      = 0
IRQ_SLOT_READY = 1
IRQ_DL_SWAP    = 2
IRQ_UL_SWAP    = 3

COUNTER_MAX = 0xFFFFFFFF

# Calibration registers
CAL_ONE_WORD    = 0x0000_4000
CAL_COUNT_MOD   = 256
CAL_CTRL_ENABLE = 1 << 0
CAL_CTRL_COMMIT = 1 << 1


def slot_later(a, b):
    """True when slot a is later than slot b, by serial comparison modulo 256."""
    diff = (a - b) % SLOT_MOD
    return diff != 0 and diff < SLOT_MOD // 2


def slot_older(a, b):
    """Every other nonzero distance, 128 included, counts as older."""
    return a % SLOT_MOD != b % SLOT_MOD and not slot_later(a, b)


def far_behind(slot, current):
    """True when ``slot`` is older than ``current`` by 64 to 128, outside the slot
    record window, so that a symbol of it begins a new slot."""
    return WINDOW_BEHIND < (current - slot) % SLOT_MOD <= SLOT_MOD // 2


def merge_strobes(old, value, strobes):
    """A 32-bit register after a write of ``value`` with byte strobes ``strobes``."""
    mask = sum(0xFF << (8 * byte) for byte in range(4) if strobes >> byte & 1)
    return (old & ~mask | value & mask) & 0xFFFFFFFF


def in_window(slot, newest):
    """True when a record of ``slot`` is kept while ``newest`` is the newest slot begun."""
    behind = (newest - slot) % SLOT_MOD
    return behind <= WINDOW_BEHIND or behind >= SLOT_MOD - WINDOW_AHEAD


# ----------------------------------------------------------------------------
# Records
# ----------------------------------------------------------------------------

@dataclass(frozen=True)
class ErrorEvent:
    code: int
    slot: int
    group: int

    def __str__(self):
        return f"{ERR_NAME.get(self.code, self.code)}(slot {self.slot}, group {self.group})"


@dataclass(frozen=True)
class Task:
    slot: int
    group: int
    bank: int
    own_mask: int
    null_mask: int
    dl_reg: int
    ul_noise: int
    layer_map: tuple
    cal: Calibration = Calibration()
    cal_take: bool = False
    order_start: bool = False


@dataclass
class Decision:
    """Outcome of one symbol start."""

    direction: int
    slot: int
    bank: object = None
    serving_slot: object = None
    stale: bool = False
    excess: bool = False
    late: bool = False
    swap: bool = False

    @property
    def zero(self):
        return self.bank is None


@dataclass
class SlotRecord:
    number: int
    bank: object = None
    closed: bool = False
    counts: dict = field(default_factory=lambda: {DL: None, UL: None})
    accepted_groups: list = field(default_factory=list)
    done_groups: set = field(default_factory=set)
    last_group: object = None
    late: bool = False
    fallback: object = None
    passed: dict = field(default_factory=lambda: {DL: False, UL: False})
    started: dict = field(default_factory=lambda: {DL: False, UL: False})
    completed: dict = field(default_factory=lambda: {DL: 0, UL: 0})
    cal: object = None
    cal_take: bool = False


@dataclass
class Bank:
    state: int = FREE
    slot: int = 0
    forgotten: bool = False
    expired: bool = False
    cal: Calibration = Calibration()
    serial: int = 0


@dataclass
class Stream:
    slot: object = None
    bank: object = None
    started: int = 0
    passed: bool = False
    zero_slot: object = None
    open_symbols: deque = field(default_factory=deque)


# ----------------------------------------------------------------------------
# Error log, interrupts and counters
# ----------------------------------------------------------------------------

class RegisterModel:
    """ERR_STATUS, ERR_FIRST, ERR_COUNT, the RC counters and IRQ_STATUS."""

    COUNTERS = ("CNT_LATE_JOB", "CNT_DESC_REJECT", "CNT_GROUP_MALFORMED", "CNT_RANK_DROP",
                "CNT_LAYER_COLLAPSE", "CNT_PIVOT_FLOOR", "CNT_SATURATION")

    def __init__(self):
        self.reset()

    def reset(self):
        self.err_status = 0
        self.err_first = None
        self.err_count = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.counters = {name: 0 for name in self.COUNTERS}
        self.log = []

    def errors(self, events):
        """Log the error events of one cycle."""
        events = list(events)
        if not events:
            return
        if self.err_status == 0 and self.err_first is None:
            self.err_first = min(events, key=lambda event: event.code)
        for event in events:
            self.err_status |= 1 << event.code
            self.err_count = min(self.err_count + 1, COUNTER_MAX)
            self.log.append(event)
        self.irq_status |= 1 << IRQ_ERROR

    def count(self, name, amount=1):
        self.counters[name] = min(self.counters[name] + amount, COUNTER_MAX)

    def interrupt(self, bit):
        self.irq_status |= 1 << bit

    def write_err_status(self, value):
        self.err_status &= ~value
        if self.err_status == 0:
            self.err_first = None

    def write_irq_status(self, value):
        self.irq_status &= ~value

    def read_counter(self, name):
        return self.counters[name]

    def clear_counter(self, name):
        self.counters[name] = 0

    @property
    def irq(self):
        return (self.irq_status & self.irq_enable) != 0

    @property
    def err_first_word(self):
        if self.err_first is None:
            return 0
        event = self.err_first
        return (event.code & 0xF) | (event.slot & 0xFF) << 8 | (event.group & 0x7F) << 16 | 1 << 31


# ----------------------------------------------------------------------------
# Calibration registers
# ----------------------------------------------------------------------------

class CalRegisters:
    """CAL_CTRL, CAL_STATUS.PENDING and the shadow table of the register file.

    ``commit`` is the commit that the sequencer has still to take, and
    ``pending`` stays set after the take until the engine has copied the
    table (``loaded``). Refused writes log their error in ``regs`` and return
    False. The commit count and the stream counts of CAL_STATUS live in the
    sequencer (``ControlModel.cal_status``).
    """

    def __init__(self, num_ant, regs=None):
        self.num_ant = num_ant
        self.regs = regs if regs is not None else RegisterModel()
        self.reset()

    def reset(self):
        self.table = [CAL_ONE_WORD] * self.num_ant
        self.enable = False
        self.pending = False
        self.commit = False
        self.commit_enable = False

    def _refuse(self, code, group):
        self.regs.errors([ErrorEvent(code, 0, group)])
        return False

    def write_coef(self, antenna, value, strobes=0xF):
        if self.pending:
            return self._refuse(ERR_CAL_PENDING, antenna)
        word = merge_strobes(self.table[antenna], value, strobes)
        if not cal_in_range(word):
            return self._refuse(ERR_CAL_RANGE, antenna)
        self.table[antenna] = word
        return True

    def write_ctrl(self, value, strobes=0xF):
        if self.pending:
            return self._refuse(ERR_CAL_PENDING, 0)
        if not strobes & 1:
            return True
        self.enable = bool(value & CAL_CTRL_ENABLE)
        if value & CAL_CTRL_COMMIT:
            self.pending = True
            self.commit = True
            self.commit_enable = self.enable
        return True

    def read_ctrl(self):
        return int(self.enable)

    def take(self):
        """The sequencer takes the commit. Returns its enable and table."""
        if not self.commit:
            raise AssertionError("calibration take without a commit")
        self.commit = False
        return self.commit_enable, tuple(self.table)

    def loaded(self):
        self.pending = False


# ----------------------------------------------------------------------------
# Sequencer: descriptors, slots, banks and streams
# ----------------------------------------------------------------------------

class ControlModel:
    """Job sequencer of Interface Specification sections 4 and 5.

    ``events`` collects what the design reports, in order, as tuples:
    ("error", ErrorEvent), ("assign", bank, slot), ("complete", bank, slot),
    ("release", bank, slot), ("abandon", slot, bank), ("swap", direction, bank),
    ("reject", descriptor), ("drop", descriptor), ("cal_take", bank, slot, binding),
    ("expire",) when the slot records expire, ("forget", slot) when a push lets
    the ingest forget a remembered slot, and ("take", descriptor, outcome) for
    every descriptor popped, in queue order. A descriptor discarded after the
    start of a pause is named to the ingest by ("abandon", slot, None).
    ``take_events`` empties it. ``calibration`` holds the CalRegisters whose
    commits the sequencer takes, or None.

    With ``dispatch_hold`` a descriptor is accepted only once every task of the
    descriptors before it has been dispatched, as in the design (section 5.1).
    It suits a bench that calls ``task_dispatched`` in the cycle in which the
    design dispatches each task. A bench that takes every task as dispatched at
    once leaves it off, and the model then accepts a descriptor as soon as it
    has a bank, except that a descriptor that drops a bank while tasks are
    pending is given a bank as free after the drop.
    """

    def __init__(self, num_group=68, num_layer=16, regs=None, weights_only=False,
                 calibration=None, dispatch_hold=False):
        self.num_group = num_group
        self.num_layer = num_layer
        self.regs = regs if regs is not None else RegisterModel()
        self.weights_only = weights_only
        self.calibration = calibration
        self.dispatch_hold = dispatch_hold
        self.choose_bank = min
        self.reset()

    def reset(self):
        self.enable = False
        self.queue = deque()
        self.banks = [Bank(), Bank()]
        self.streams = {DL: Stream(), UL: Stream()}
        self.slots = {}
        self.open_slot = None
        self.previous_slot = None
        self.pending_tasks = deque()
        self.events = []
        self.late_slots = []
        self.newest = None
        self.regs.reset()

        # Slot record expiry
        self.slot_timeout = SLOT_TIMEOUT_RESET
        self.idle_cycles = 0
        self.decided = False
        self.discarding = 0

        # Commit binding in force
        self.cal = Calibration()
        self.assignments = 0
        self.take_serial = None
        if self.calibration is not None:
            self.calibration.reset()

    # ---- records -----------------------------------------------------------

    def slot(self, number):
        number %= SLOT_MOD
        if number not in self.slots:
            self.slots[number] = SlotRecord(number)
        return self.slots[number]

    def take_events(self):
        events, self.events = self.events, []
        return events

    def _error(self, code, slot, group=0):
        event = ErrorEvent(code, slot % SLOT_MOD, group)
        self.regs.errors([event])
        self.events.append(("error", event))
        return event

    @property
    def queue_level(self):
        return len(self.queue)

    def bank_holding(self, slot, state=None):
        for index, bank in enumerate(self.banks):
            if bank.state != FREE and bank.slot == slot and (state is None or bank.state == state):
                return index
        return None

    # ---- descriptors -------------------------------------------------------

    def push(self, descriptor):
        """Push one descriptor. Returns False when the queue was full."""
        if len(self.queue) >= QUEUE_DEPTH:
            self._error(ERR_QUEUE_FULL, descriptor.slot, descriptor.first_group)
            return False

        # A slot that no stream has reached is posted afresh, so the ingest
        # stops draining its estimates
        slot = descriptor.slot % SLOT_MOD
        if not any(self._reached(direction, slot) for direction in DIRECTIONS):
            self.events.append(("forget", slot))
        self.queue.append(descriptor)
        self.settle()
        return True

    def set_enable(self, value):
        self.enable = bool(value)
        self.settle()

    def reject_reason(self, desc):
        if desc.first_group > desc.last_group:
            return "first group above last group"
        if desc.last_group >= self.num_group:
            return "last group beyond NUM_GROUP"
        if desc.own_mask & 0xFFFF == 0:
            return "empty own mask"
        if desc.own_mask >> self.num_layer:
            return "own mask above NUM_LAYER"
        lanes = [desc.layer_map[user] for user in desc.active_users()]
        if len(set(lanes)) != len(lanes):
            return "two users on one lane"
        slot = desc.slot % SLOT_MOD
        if self.previous_slot is not None and slot_older(slot, self.previous_slot):
            return "slot older than the previous descriptor"
        if slot == self.previous_slot and self.slot(slot).closed:
            return "slot of the previous descriptor already closed"
        # With no earlier slot to compare with, the inline build drops an
        # unstarted bank of the slot instead, and a descriptor of the open slot
        # that does not follow on begins a new slot of that number
        restart = self._restart(slot)
        held = self.bank_holding(slot)
        if slot != self.open_slot and held is not None:
            if not restart or self._bank_started(held):
                return "slot still held by a bank"
        if slot == self.open_slot and not restart:
            record = self.slot(slot)
            if record.last_group is not None and desc.first_group <= record.last_group:
                return "range not above the previous range of the slot"
        for direction in DIRECTIONS:
            current = self.streams[direction].slot
            if current is not None and not slot_later(slot, current):
                return "slot already started"
        return None

    def _restart(self, slot):
        """True when the inline build compares a descriptor of this slot with
        no earlier slot, or the slot lies 64 to 127 slots after the previous
        one, which only a pause or a jump gives."""
        if self.weights_only:
            return False
        return self.previous_slot is None or 64 <= (slot - self.previous_slot) % SLOT_MOD < 128

    def _continues_open(self, desc):
        slot = desc.slot % SLOT_MOD
        if slot != self.open_slot:
            return False
        if not self._restart(slot):
            return True
        last = self.slot(slot).last_group
        return last is None or desc.first_group > last

    def _bank_started(self, index):
        record = self.slots.get(self.banks[index].slot)
        return record is not None and (record.started[DL] or record.started[UL])

    def _close(self, record, desc=None):
        if record.closed:
            return
        record.closed = True
        if desc is not None:
            record.counts = {DL: desc.num_dl_symbols, UL: desc.num_ul_symbols}
        if self.open_slot == record.number:
            self.open_slot = None

    def _held_with_unknown_counts(self, slot):
        record = self.slots.get(slot)
        if record is None or record.counts[DL] is not None:
            return None
        in_bank = record.bank is not None
        current = any(self.streams[d].slot == slot for d in DIRECTIONS)
        return record if (in_bank or record.late or current) else None

    def _rejected(self, desc, reason):
        slot = desc.slot % SLOT_MOD
        self.queue.popleft()
        self.events.append(("take", desc, TAKE_OF_REASON[reason]))
        self._error(ERR_DESC_REJECT, slot, desc.first_group)
        self.regs.count("CNT_DESC_REJECT")
        self.events.append(("reject", desc, reason))
        if not desc.end_of_slot:
            return
        if slot == self.open_slot:
            self._close(self.slot(slot), desc)
            return
        record = self._held_with_unknown_counts(slot)
        if record is not None:
            record.counts = {DL: desc.num_dl_symbols, UL: desc.num_ul_symbols}

    def settle(self):
        """Take descriptors from the queue until it is empty or the head waits for a bank."""
        while True:
            progressed = self._discard()
            while self.enable and self.queue:
                desc = self.queue[0]
                reason = self.reject_reason(desc)
                slot = desc.slot % SLOT_MOD
                if reason is not None:
                    self._rejected(desc, reason)
                    progressed = True
                    continue

                # A descriptor that begins a new slot closes the open slot at the
                # head of the queue
                continuing = self._continues_open(desc)
                if self.open_slot is not None and not continuing:
                    self._close(self.slot(self.open_slot))
                    progressed = True

                # A bank free before a drop is taken in the cycle of the drop,
                # unless the descriptor waits there for a dropped bank of its
                # own number or for the tasks before it to be dispatched
                free_before = [index for index, bank in enumerate(self.banks)
                               if bank.state == FREE]
                waits = self.bank_holding(slot) is not None or bool(self.pending_tasks)
                if self._restart(slot) and not continuing:
                    progressed |= self._drop_stale_banks(slot)
                if self.dispatch_hold and self.pending_tasks:
                    break

                record = self.slot(slot)
                if record.bank is None:
                    free = [index for index, bank in enumerate(self.banks) if bank.state == FREE]
                    if free_before and not waits:
                        free = free_before
                    if not free:
                        break

                    # The slot begins afresh, whatever its number held before
                    record = self.slots[slot] = SlotRecord(slot)
                    bank = self.choose_bank(free)
                    self.assignments += 1
                    take = self._take_commit(bank, slot)
                    self.banks[bank] = Bank(WRITING, slot, cal=self.cal, serial=self.assignments)
                    record.bank = bank
                    record.cal = self.cal
                    record.cal_take = take
                    self.events.append(("assign", bank, slot))

                order_start = self.previous_slot is None
                self.queue.popleft()
                self.events.append(("take", desc, TAKE_ACCEPTED))
                if self.weights_only:
                    self.events.append(("accept", desc))
                self.open_slot = slot
                self.previous_slot = slot
                record.last_group = desc.last_group
                for group in desc.groups():
                    record.accepted_groups.append(group)
                    self.pending_tasks.append(Task(
                        slot, group, record.bank, desc.own_mask, desc.null_mask,
                        desc.dl_reg, desc.ul_noise, tuple(desc.layer_map),
                        self.banks[record.bank].cal, record.cal_take, order_start))
                    record.cal_take = False
                    order_start = False
                if desc.end_of_slot:
                    self._close(record, desc)
                progressed = True

            progressed |= self._update_banks()
            if not progressed:
                return

    def _discard(self):
        """Descriptors queued at the start of a pause leave the head unchecked,
        whatever CTRL.ENABLE, and name their slots to the ingest."""
        discarded = False
        while self.discarding and self.queue:
            desc = self.queue.popleft()
            self.discarding -= 1
            self.events.append(("take", desc, TAKE_DISCARDED))
            self.events.append(("abandon", desc.slot % SLOT_MOD, None))
            discarded = True
        self.discarding = min(self.discarding, len(self.queue))
        return discarded

    def _drop_stale_banks(self, slot=None):
        """A descriptor that begins a new slot with no earlier slot to compare
        with frees every writing or complete bank that no stream has started,
        except the banks of the 63 slots before its own. The start of a pause
        (``slot`` None) frees all of them."""
        dropped = False
        for index, bank in enumerate(self.banks):
            if bank.state == FREE or self._bank_started(index):
                continue
            if slot is not None and 0 < (slot - bank.slot) % SLOT_MOD <= WINDOW_BEHIND:
                continue
            record = self.slot(bank.slot)
            if bank.state == WRITING:
                self._abandon(record)
                if self.open_slot == record.number:
                    self._close(record)
            else:
                self._release(index, remember=False)

            # The dropped slot is forgotten with its counts, so a stream that
            # begins it later declares it late with unknown counts
            if not record.late:
                del self.slots[record.number]
            dropped = True
        return dropped

    def _release(self, index, remember=True):
        bank = self.banks[index]
        self.events.append(("release", index, bank.slot))
        self.banks[index] = Bank(FREE, bank.slot)
        record = self.slots.get(bank.slot)
        if record is not None:
            record.bank = None

            # A bank released because of an expiry or a drop leaves no zero-count memory
            if remember and not bank.expired:
                self._remember_zero_slot(record)
        for stream in self.streams.values():
            if stream.bank == index:
                stream.bank = None

    def _update_banks(self):
        changed = False
        for index, bank in enumerate(self.banks):
            if bank.state != WRITING:
                continue
            record = self.slot(bank.slot)
            if record.closed and set(record.accepted_groups) <= record.done_groups \
                    and not any(task.slot == bank.slot for task in self.pending_tasks):
                bank.state = COMPLETE
                self.regs.interrupt(IRQ_SLOT_READY)
                self.events.append(("complete", index, bank.slot))
                changed = True

        # No stream releases a bank in the weights-only build
        if self.weights_only:
            return changed
        for index, bank in enumerate(self.banks):
            if bank.state == COMPLETE and self._releasable(index):
                self._release(index)
                changed = True
        return changed

    def _remember_zero_slot(self, record):
        # The later slot is kept when two releases come out of slot order
        for direction in DIRECTIONS:
            if record.counts[direction] != 0 or record.started[direction]:
                continue
            stream = self.streams[direction]
            if stream.zero_slot is None or slot_later(record.number, stream.zero_slot):
                stream.zero_slot = record.number

    # ---- release -----------------------------------------------------------

    def status_written(self, slot):
        """Weights-only build: the write response of the slot's status record has
        returned. The bank is freed, and the slot of the last accepted descriptor
        is forgotten unless a later slot has been accepted since (section 8.6)."""
        slot %= SLOT_MOD
        index = self.bank_holding(slot, COMPLETE)
        if index is None:
            raise AssertionError(f"status record of slot {slot} without a complete bank")
        self.events.append(("release", index, slot))
        self.banks[index] = Bank(FREE, slot)

        # A later descriptor naming the slot opens it afresh
        del self.slots[slot]
        if self.previous_slot == slot:
            self.previous_slot = None
        self.settle()

    def finished(self, direction, slot):
        """True when the stream is finished with the slot (section 5.3)."""
        stream = self.streams[direction]
        if stream.slot is not None and slot_later(stream.slot, slot):
            return True
        record = self.slots.get(slot)
        if record is None:
            return False
        count = record.counts[direction]
        if count is None:
            return False
        return record.completed[direction] >= count

    def _releasable(self, index):
        slot = self.banks[index].slot

        # A slot more than 64 ahead of the newest slot begun is outside the window too
        outside = self.banks[index].forgotten \
            or (self.newest is not None and not in_window(slot, self.newest))
        if not outside and not all(self.finished(direction, slot) for direction in DIRECTIONS):
            return False
        for record in self.slots.values():
            if record.late and record.fallback == (index, slot):
                if not all(self.finished(direction, record.number) for direction in DIRECTIONS):
                    return False
        for stream in self.streams.values():
            if any(bank == index for _, bank in stream.open_symbols):
                return False
        if index == self.fallback_bank():
            return False
        return True

    # ---- tasks and groups --------------------------------------------------

    def task_dispatched(self):
        """The next expected task, removed from the pending list, or None. With
        ``dispatch_hold`` the last one lets the head of the queue be taken."""
        if not self.pending_tasks:
            return None
        task = self.pending_tasks.popleft()
        if self.dispatch_hold and not self.pending_tasks:
            self.settle()
        return task

    def group_done(self, bank, slot, group):
        """A group written into a bank. Returns False if the weight store would drop it."""
        if self.banks[bank].state != WRITING or self.banks[bank].slot != slot:
            return False
        self._cal_copied(self.banks[bank].serial)
        self.slot(slot).done_groups.add(group)
        self.settle()
        return True

    # ---- symbols -----------------------------------------------------------

    def fallback_bank(self):
        best = None
        for index, bank in enumerate(self.banks):
            if bank.state != COMPLETE or bank.forgotten:
                continue
            record = self.slots.get(bank.slot)
            if record is None or not (record.started[DL] or record.started[UL]):
                continue
            if best is None or slot_later(bank.slot, self.banks[best].slot):
                best = index
        return best

    def _abandon(self, record):
        self.events.append(("abandon", record.number, record.bank))
        self.pending_tasks = deque(t for t in self.pending_tasks if t.slot != record.number)
        index = record.bank
        if index is None or self.banks[index].state != WRITING:
            return
        self.banks[index] = Bank(FREE, record.number)
        record.bank = None

    def _reached(self, direction, slot):
        current = self.streams[direction].slot
        return current is not None and not slot_later(slot, current)

    def _declare_late(self, record):
        # A slot declared late anew has lost the counts of its first declaration
        if record.late:
            record.counts = {DL: None, UL: None}

        # Only late slots that a stream has yet to reach are remembered, two at most
        record.late = True
        self.late_slots = [slot for slot in self.late_slots
                           if not all(self._reached(d, slot) for d in DIRECTIONS)]
        if not all(self._reached(d, record.number) for d in DIRECTIONS):
            self.late_slots.append(record.number)
            if len(self.late_slots) > 2:
                self.late_slots.pop(0)
        fallback = self.fallback_bank()
        record.fallback = None if fallback is None else (fallback, self.banks[fallback].slot)

        # Each stream that has passed the slot on a declared count of zero by now
        for direction in DIRECTIONS:
            zero = self.streams[direction].zero_slot
            record.passed[direction] = zero is not None and \
                (zero == record.number or slot_later(zero, record.number))
        self._error(ERR_LATE_JOB, record.number, 0)
        self.regs.count("CNT_LATE_JOB")
        self._abandon(record)
        return fallback

    def _fallback_of(self, record):
        if record.fallback is None:
            return None
        index, slot = record.fallback
        bank = self.banks[index]
        return index if bank.state == COMPLETE and bank.slot == slot else None

    def _advance_window(self, slot, far=False):
        """Drop the records that a newly begun slot leaves outside the window. A slot
        far behind the stream's current slot becomes the newest as well."""
        if self.newest is not None and not slot_later(slot, self.newest) and not far:
            return
        self.newest = slot

        # Going back, a stream record or late slot later than the new newest slot goes too
        if far:
            for stream in self.streams.values():
                if stream.slot is not None and slot_later(stream.slot, slot):
                    stream.slot = None
                    stream.bank = None
                    stream.started = 0
                    stream.passed = False
            self.late_slots = [late for late in self.late_slots if not slot_later(late, slot)]
        for stream in self.streams.values():
            if stream.slot is not None and not in_window(stream.slot, slot):
                stream.slot = None
                stream.bank = None
                stream.started = 0
                stream.passed = False
            if stream.zero_slot is not None and not in_window(stream.zero_slot, slot):
                stream.zero_slot = None
        if self.previous_slot is not None and not in_window(self.previous_slot, slot):
            self.previous_slot = None
        self.late_slots = [late for late in self.late_slots if in_window(late, slot)]
        for bank in self.banks:
            if bank.state != FREE and not in_window(bank.slot, slot):
                bank.forgotten = True
        for number in list(self.slots):
            if not in_window(number, slot) and self.bank_holding(number) is None \
                    and number != self.open_slot:
                del self.slots[number]

    def _abandon_passed(self):
        """A bank still being written for a slot that both streams have passed."""
        for index, bank in enumerate(self.banks):
            if bank.state != WRITING:
                continue
            if not all(self.streams[d].slot is not None
                       and slot_later(self.streams[d].slot, bank.slot) for d in DIRECTIONS):
                continue
            record = self.slot(bank.slot)
            self._abandon(record)
            if self.open_slot == record.number:
                self._close(record)
            self.settle()

    def sym_start(self, direction, slot):
        """A symbol starts on one stream. Returns the Decision."""
        slot %= SLOT_MOD
        self.idle_cycles = 0
        self.decided = True
        stream = self.streams[direction]
        decision = Decision(direction, slot)
        far = stream.slot is not None and far_behind(slot, stream.slot)
        self._advance_window(slot, far)

        if stream.slot is None or slot_later(slot, stream.slot) or far:
            stream.slot = slot
            stream.started = 0
            stream.passed = False
            record = self.slot(slot)
            record.started[direction] = True
            if record.late and slot in self.late_slots:
                stream.bank = self._fallback_of(record)
                stream.passed = record.passed[direction]
            else:
                ready = self.bank_holding(slot, COMPLETE)
                if ready is not None and self.banks[ready].expired:
                    ready = None
                if ready is not None:
                    stream.bank = ready
                    decision.swap = True
                    self.regs.interrupt(IRQ_DL_SWAP if direction == DL else IRQ_UL_SWAP)
                    self.events.append(("swap", direction, ready))
                elif stream.zero_slot is not None and not slot_later(slot, stream.zero_slot):
                    # The stream has passed this slot on a declared count of zero
                    decision.late = True
                    stream.bank = self._declare_late(record)
                    stream.passed = True
                else:
                    decision.late = True
                    stream.bank = self._declare_late(record)
        elif slot != stream.slot:
            decision.stale = True
            self._error(ERR_STALE_SLOT, slot, 0)
            stream.open_symbols.append((None, None))
            self.settle()
            return decision

        stream.started += 1
        count = self.slot(slot).counts[direction]
        if stream.passed or (count is not None and stream.started > count):
            decision.excess = True
            self._error(ERR_SYMBOL_COUNT, slot, 0)
        else:
            decision.bank = stream.bank
            if stream.bank is not None:
                decision.serving_slot = self.banks[stream.bank].slot
        stream.open_symbols.append((None if decision.excess else slot, decision.bank))
        self.settle()
        self._abandon_passed()
        return decision

    def sym_end(self, direction):
        """The oldest open symbol of the stream has completed."""
        stream = self.streams[direction]
        if not stream.open_symbols:
            raise AssertionError(f"{DIR_NAME[direction]} symbol end without an open symbol")
        slot, _ = stream.open_symbols.popleft()
        if slot is not None:
            self.slot(slot).completed[direction] += 1
        self.settle()

    # ---- slot record expiry ------------------------------------------------

    def write_slot_timeout(self, value, strobes=0xF):
        self.slot_timeout = merge_strobes(self.slot_timeout, value, strobes) & SLOT_TIMEOUT_MASK

    def elapse(self, cycles):
        """Core cycles pass. Each time the count since the last symbol decision
        reaches a nonzero SLOT_TIMEOUT, the slot records expire and the count
        starts again. A decision in the cycle of the expiry still finds the
        records. No descriptor is taken at the start of a pause, the first
        expiry after a decision. The weights-only build keeps its records.
        Returns True when the records expired."""
        self.idle_cycles += cycles
        if self.weights_only or self.slot_timeout == 0:
            return False
        expired = False
        while self.idle_cycles > self.slot_timeout:
            self.idle_cycles -= self.slot_timeout
            self._expire()
            expired = True
        return expired

    def _expire(self):
        self.events.append(("expire",))
        pause = self.decided
        self.decided = False
        self.newest = None
        self.late_slots = []
        for stream in self.streams.values():
            stream.slot = None
            stream.bank = None
            stream.started = 0
            stream.passed = False
            stream.zero_slot = None
        self.previous_slot = None
        for record in self.slots.values():
            record.late = False
            record.fallback = None

        # A complete bank of a started slot loses its stream pointers and the
        # fallback, and no stream swaps to it while symbols in flight hold it
        for bank in self.banks:
            record = self.slots.get(bank.slot)
            if bank.state == COMPLETE and record is not None \
                    and (record.started[DL] or record.started[UL]):
                bank.forgotten = True
                bank.expired = True

        # The first expiry after a decision starts a pause. What software
        # posted before it and no stream has started is ended, and the slots
        # that it abandons or discards are named after the expiry.
        if pause:
            if self.open_slot is not None:
                self._close(self.slot(self.open_slot))
            self.discarding = len(self.queue)
            self._discard()
            self._drop_stale_banks()

        # Only the records of slots still held by a bank, and of the open slot, stay
        self.settle()
        for number in list(self.slots):
            if self.bank_holding(number) is None and number != self.open_slot:
                del self.slots[number]

    # ---- calibration -------------------------------------------------------

    def _take_commit(self, bank, slot):
        """A pending commit is taken in the cycle in which a bank is assigned, and
        the first job into that bank carries the take."""
        if self.calibration is None or not self.calibration.commit:
            return False
        enable, table = self.calibration.take()
        self.cal = Calibration(enable=enable, count=(self.cal.count + 1) % CAL_COUNT_MOD,
                               row=1 - self.cal.row, table=table)
        self.take_serial = self.assignments
        self.events.append(("cal_take", bank, slot, self.cal))
        return True

    def _cal_copied(self, serial):
        """A group of the taking bank or of a later one has been written, so the
        engine has copied the table, even when the taking job itself was
        dropped by the ingest."""
        if self.take_serial is None or serial < self.take_serial:
            return
        self.take_serial = None
        if self.calibration is not None:
            self.calibration.loaded()

    def bank_binding(self, index):
        return self.banks[index].cal

    def slot_binding(self, slot):
        """Binding that the bank of ``slot`` was given, or None when the slot never
        had a bank or its record has been dropped."""
        record = self.slots.get(slot % SLOT_MOD)
        return None if record is None else record.cal

    def stream_cal_count(self, direction):
        """Commit count of the bank in force on a stream, 0 while it has none."""
        bank = self.streams[direction].bank
        return 0 if bank is None else self.banks[bank].cal.count

    def cal_status(self):
        """CAL_STATUS as the registers show it."""
        pending = self.calibration is not None and self.calibration.pending
        value = int(pending) | self.cal.count << 8
        if not self.weights_only:
            value |= self.stream_cal_count(DL) << 16 | self.stream_cal_count(UL) << 24
        return value

    # ---- views -------------------------------------------------------------

    def bank_states(self):
        return [(bank.state, bank.slot) for bank in self.banks]

    def serving(self, direction, bank):
        """True while an open symbol or the stream pointer can still read the bank."""
        stream = self.streams[direction]
        if stream.bank != bank or stream.slot is None:
            return False
        return not self.finished(direction, stream.slot)


# ----------------------------------------------------------------------------
# Channel ingest matching
# ----------------------------------------------------------------------------

@dataclass
class GroupOutcome:
    kind: str
    slot: int
    group: int


class IngestModel:
    """Matching of arriving channel groups with dispatched groups (section 5.4).

    ``dispatch`` appends a task in dispatch order, ``abandon`` names a slot
    that the sequencer has declared late or abandoned, ``renew`` a slot that
    the sequencer has given a bank, ``forget`` a slot whose descriptor was
    pushed before either stream reached it, ``expire`` passes on an expiry of
    the slot records, and ``arrive`` queues one arriving group. A group of a
    remembered slot is drained at once. Any other group is classified only
    while a group is expected, as the ingest holds it until then. Outcomes
    are "accept", "muted" (malformed, or skipped by a later arrival), "drain"
    and "silent", collected in ``outcomes``. ``remembered`` holds the last
    distinct slots named by an abandon, the most recently named last, and
    ``newest`` the newest slot seen in a task, an abandon or a group_start
    beat taken.
    """

    def __init__(self, regs=None):
        self.regs = regs if regs is not None else RegisterModel()
        self.reset()

    def reset(self):
        self.expected = deque()
        self.arrivals = deque()
        self.remembered = []
        self.newest = None
        self.dispatched_slots = set()
        self.outcomes = []

    def _see(self, slot, restart=False):
        """Move the newest slot, then forget the remembered slots that are 64 or
        more behind it or later than it."""
        if restart or self.newest is None or slot_later(slot, self.newest):
            self.newest = slot
        self.remembered = [number for number in self.remembered
                           if (self.newest - number) % SLOT_MOD < INGEST_REACH]

    def dispatch(self, slot, group, order_start=False):
        slot %= SLOT_MOD
        self._see(slot, restart=order_start)
        self.expected.append((slot, group))
        self.dispatched_slots.add(slot)
        self._process()

    def abandon(self, slot):
        slot %= SLOT_MOD
        behind = None if self.newest is None else (self.newest - slot) % SLOT_MOD
        self._see(slot, restart=behind is None or behind >= INGEST_REACH)

        # A slot named again moves to the newest place
        if slot in self.remembered:
            self.remembered.remove(slot)
        self.remembered.append(slot)
        del self.remembered[:-INGEST_REMEMBERED]
        self.expected = deque(item for item in self.expected if item[0] != slot)
        self._process()

    def expire(self):
        """The slot records of the sequencer expire, and the ingest forgets its
        remembered slots and its newest slot."""
        self.remembered = []
        self.newest = None
        self._process()

    def renew(self, slot):
        """The sequencer has given the slot a bank, so a remembered slot is
        forgotten before the first task of its new descriptor."""
        slot %= SLOT_MOD
        if slot in self.remembered:
            self.remembered.remove(slot)
        self._process()

    def forget(self, slot):
        """A descriptor of the slot has been pushed before either stream reached
        it, so its estimates sent from now on are matched with its tasks."""
        self.renew(slot)

    def arrive(self, slot, group, well_formed=True):
        """Queue one arriving group. Returns the outcomes it caused so far."""
        first = len(self.outcomes)
        self.arrivals.append((slot % SLOT_MOD, group, well_formed))
        self._process()
        return self.outcomes[first:]

    @property
    def waiting(self):
        return len(self.arrivals)

    def _log(self, code, slot, group):
        self.regs.errors([ErrorEvent(code, slot, group)])
        self.regs.count("CNT_GROUP_MALFORMED")

    @staticmethod
    def later(a, b):
        if a[0] != b[0]:
            return slot_later(a[0], b[0])
        return a[1] > b[1]

    def _process(self):
        while self.arrivals:
            slot, group, well_formed = self.arrivals[0]
            arrival = (slot, group)
            if slot in self.remembered:
                self.arrivals.popleft()
                self._see(slot)
                self.outcomes.append(GroupOutcome("silent", slot, group))
                continue
            if not self.expected:
                return
            if slot not in self.dispatched_slots:
                self.arrivals.popleft()
                self._see(slot)
                self._log(ERR_GROUP_ORDER, slot, group)
                self.outcomes.append(GroupOutcome("drain", slot, group))
                continue
            while self.expected and self.later(arrival, self.expected[0]):
                skipped = self.expected.popleft()
                self._log(ERR_GROUP_ORDER, *skipped)
                self.outcomes.append(GroupOutcome("muted", *skipped))
            if not self.expected:
                # every expected group was skipped; the arrival waits for the next
                return
            self.arrivals.popleft()
            self._see(slot)
            if self.expected[0] == arrival:
                self.expected.popleft()
                if well_formed:
                    self.outcomes.append(GroupOutcome("accept", slot, group))
                else:
                    self._log(ERR_GROUP_MALFORMED, slot, group)
                    self.outcomes.append(GroupOutcome("muted", slot, group))
            else:
                self._log(ERR_GROUP_ORDER, slot, group)
                self.outcomes.append(GroupOutcome("drain", slot, group))
