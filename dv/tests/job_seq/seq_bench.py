# ============================================================================
# seq_bench.py
# Unit testbench harness of ivm_job_seq
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from common import packed
from common.env import core_clock
from model import control
from model.control import COMPLETE, DL, UL, WRITING

class BenchError(AssertionError):
    pass


CAL_CTRL = packed.Layout("ivm_cal_ctrl_t", [("enable", 1), ("commit", 1)])
COUNT_MOD = 1 << packed.CAL_COUNT_W


class CalBinding:
    """Commit binding of Interface Specification sections 4 and 5, driven by
    the bank assignments and abandonments of the control model."""

    def __init__(self):
        self.count = 0
        self.row = 0
        self.enable = 0
        self.commit = None
        self.banks = [(0, 0, 0), (0, 0, 0)]
        self.first = [False, False]
        self.take = [False, False]
        self.carry = False
        self.takes = 0

    def assign(self, bank):
        took = self.commit is not None
        if took:
            self.count = (self.count + 1) % COUNT_MOD
            self.row ^= 1
            self.enable = self.commit
            self.commit = None
            self.takes += 1
        self.banks[bank] = (self.row, self.enable, self.count)
        self.first[bank] = True
        self.take[bank] = took or self.carry
        self.carry = False

    def abandon(self, bank):
        if bank is not None and self.take[bank]:
            self.carry = True
            self.take[bank] = False


class SeqBench:
    """Drives ivm_job_seq as the registers, the ingest, the weight store and
    the apply array would, and checks it against the control model.

    Every decision-relevant stimulus is separated by ``settle`` so that the
    outcome does not depend on the internal latency of the sequencer. The
    weight store is emulated from bank_ctrl_o: a group is reported done only
    while its bank is writing its slot, as the real store would accept it.
    """

    def __init__(self, dut, num_group=68, num_layer=16, seed=1, task_ready=0.8,
                 done_delay=(1, 12), slot_timeout=0):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.model = control.ControlModel(num_group=num_group, num_layer=num_layer,
                                          dispatch_hold=True)
        self.slot_timeout = slot_timeout
        self.cal = CalBinding()
        self.cal_drive = {"enable": 0, "commit": 0}
        self.num_group = num_group
        self.task_ready_rate = task_ready
        self.done_delay = done_delay
        self.held_slots = set()
        self.ordered_abandons = True
        self.cycle = 0
        self.failures = []
        self._clear_tracking()

        packed.TASK_REQ.check_width(dut.task_req_o)
        packed.SEQ_STATUS.check_width(dut.status_o)
        packed.DESC_PUSH.check_width(dut.desc_push_i)
        packed.DESC_TAKE.check_width(dut.desc_take_o)

    def _clear_tracking(self):
        self.push_pending = deque()
        self.writes = deque()
        self.sym_queue = {DL: deque(), UL: deque()}
        self.sym_waiting = deque()
        self.open_symbols = {DL: deque(), UL: deque()}
        self.end_requests = deque()
        self.dut_errors = []
        self.dut_abandons = []
        self.dut_renews = []
        self.dut_expiries = []
        self.model_expiries = []
        self.dut_pause_starts = []
        self.model_pause_starts = []
        self.dut_decided = False
        self.dut_pulses = {"late_job": 0, "desc_reject": 0, "slot_ready": 0,
                           "dl_swap": 0, "ul_swap": 0}
        self.model_pulses = dict(self.dut_pulses)
        self.dut_clears = [0, 0]
        self.model_clears = [0, 0]
        self.last_clear = [0, 0]
        self.model_errors = []
        self.model_abandons = []
        self.model_renews = []
        self.withdrawn = set()
        self.dut_takes = []
        self.model_takes = []
        self.take_cycles = []
        self.enable_cycles = []
        self.pushes = []
        self.dut_forgets = []
        self.decision_cycles = []
        self.dut_cal_takes = 0
        self.cal_seen = []
        self.tasks_seen = []
        self.abandoned_unseen = set()
        self.history = deque(maxlen=80)
        self.last_banks = None
        self.push_drive = None
        self.push_ready = False
        self.sym_drive = None
        self.end_drive = None
        self.done_drive = None

    # ---- failures ----------------------------------------------------------

    def fail(self, message):
        text = f"cycle {self.cycle}: {message}"
        self.log.error(text)
        self.failures.append(text)

    def note(self, text):
        self.history.append(f"{self.cycle:6d} {text}")

    def check(self):
        if self.failures:
            self.log.error("recent history:\n" + "\n".join(self.history))
            raise BenchError(f"{len(self.failures)} failures, first: {self.failures[0]}")

    # ---- start and reset ---------------------------------------------------

    async def start(self):
        self.tasks = [cocotb.start_soon(core_clock(self.dut.clk).start())]
        self._idle_inputs()
        self.tasks.append(cocotb.start_soon(self._monitor()))
        await self.reset()
        self.tasks.append(cocotb.start_soon(self._drive()))

    def stop(self):
        """End the clock, driver and monitor, so that another bench can start."""
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    def _idle_inputs(self):
        dut = self.dut
        dut.ctrl_i.value = self._ctrl(0)
        dut.cal_ctrl_i.value = 0
        dut.desc_push_i.value = 0
        dut.task_rsp_i.value = 0
        dut.group_done_i.value = 0
        dut.sym_req_i.value = 0
        dut.sym_end_i.value = 0

    def _ctrl(self, enable):
        return packed.CTRL.pack(enable=enable, num_group_active=self.num_group,
                                rank_threshold=0x100, collapse_ratio=0x100,
                                pivot_floor=0x100, dl_power_limit=0x4000,
                                watchdog_limit=0x4000, slot_timeout=self.slot_timeout)

    async def set_slot_timeout(self, cycles):
        """SLOT_TIMEOUT as the register file passes it on, with the enable kept."""
        self.slot_timeout = cycles
        await RisingEdge(self.dut.clk)
        self.dut.ctrl_i.value = self._ctrl(int(self.model.enable))
        self.model.write_slot_timeout(cycles)

    async def pause(self, cycles):
        """No symbol on either stream for ``cycles`` after the last decision has
        settled. The model counts the idle cycles and expires its records."""
        await self.settle()
        await self.cycles(cycles)
        await self.settle()

    async def reset(self, cycles=4, offset_ps=None):
        """Assert rst_n asynchronously, hold it, and release it after a rising edge."""
        if offset_ps is not None:
            await Timer(offset_ps, unit="ps")
        self.dut.rst_n.value = 0
        self.model.reset()
        self.model.write_slot_timeout(self.slot_timeout)
        self.cal = CalBinding()
        self.cal_drive = {"enable": 0, "commit": 0}
        self.held_slots = set()
        self._clear_tracking()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def enable(self, value=True):
        """CTRL.ENABLE from the next cycle on. The model takes it after any
        expiry of that cycle, because a descriptor accepted in the cycle of an
        expiry stays the last accepted one."""
        await RisingEdge(self.dut.clk)
        self.dut.ctrl_i.value = self._ctrl(int(value))
        sampled = self.cycle
        await FallingEdge(self.dut.clk)
        while self.cycle == sampled:
            await Timer(1, unit="step")
        self.enable_cycles.append((self.cycle, bool(value)))
        self.model.set_enable(value)
        self._collect_model()

    # ---- stimulus ----------------------------------------------------------

    async def push(self, descriptor):
        """Push one descriptor once the queue is ready."""
        done = cocotb.triggers.Event()
        self.push_pending.append((descriptor, done))
        await done.wait()

    async def push_all(self, descriptors):
        for descriptor in descriptors:
            await self.push(descriptor)

    async def symbol(self, direction, slot, length=4):
        """One symbol: request, answer, ``length`` cycles, end. Returns the model decision."""
        request = await self.timed_symbol(direction, slot, length)
        return request["decision"]

    async def timed_symbol(self, direction, slot, length=4):
        """As ``symbol``, returning the request with the cycles of its call and answer."""
        request = {"direction": direction, "slot": slot % 256, "length": length,
                   "done": cocotb.triggers.Event(), "decision": None, "call_cycle": self.cycle}
        self.sym_queue[direction].append(request)
        await request["done"].wait()
        return request

    async def start_symbol(self, direction, slot):
        """Request a symbol and leave it open. ``end_symbol`` closes it."""
        request = {"direction": direction, "slot": slot % 256, "length": None,
                   "done": cocotb.triggers.Event(), "decision": None,
                   "answered": cocotb.triggers.Event()}
        self.sym_queue[direction].append(request)
        await request["answered"].wait()
        return request["decision"]

    def end_symbol(self, direction):
        self.end_requests.append(direction)

    def commit(self, enable):
        """Write CAL_CTRL with COMMIT set, as the register file passes it on."""
        self.cal_drive = {"enable": int(enable), "commit": 1}
        self.cal.commit = int(enable)
        self.note(f"commit enable {int(enable)}")

    def hold(self, slot):
        self.held_slots.add(slot % 256)

    def release(self, slot):
        self.held_slots.discard(slot % 256)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # ---- driver ------------------------------------------------------------

    async def _drive(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                self._idle_inputs_keep_ctrl()
                continue

            # Push only on a ready seen after the previous push has settled, as
            # the register file never pushes into a full queue.
            dut.desc_push_i.value = 0
            if self.push_drive is not None:
                self.push_drive = None
            elif self.push_pending and self.push_ready:
                descriptor, _ = self.push_pending[0]
                dut.desc_push_i.value = packed.DESC_PUSH.pack(valid=1, desc=descriptor.to_int())
                self.push_drive = descriptor

            dut.task_rsp_i.value = int(self.rng.random() < self.task_ready_rate)
            dut.cal_ctrl_i.value = CAL_CTRL.pack(**self.cal_drive)

            if self.sym_drive is None:
                for direction in self._direction_order():
                    if self.sym_queue[direction]:
                        request = self.sym_queue[direction][0]
                        if self.open_symbols[direction]:
                            continue
                        dut.sym_req_i.value = packed.SYM_REQ.pack(valid=1, dir=direction,
                                                                  slot=request["slot"])
                        self.sym_drive = request
                        break
                else:
                    dut.sym_req_i.value = 0

            self.end_drive = None
            dut.sym_end_i.value = 0
            for direction in (DL, UL):
                opened = self.open_symbols[direction]
                if opened and opened[0]["answered_flag"] and opened[0]["length"] is not None:
                    opened[0]["length"] -= 1
                    if opened[0]["length"] <= 0 and self.end_drive is None:
                        self.end_drive = direction
            if self.end_drive is None and self.end_requests:
                direction = self.end_requests[0]
                opened = self.open_symbols[direction]
                if opened and opened[0]["answered_flag"]:
                    self.end_requests.popleft()
                    self.end_drive = direction
            if self.end_drive is not None:
                dut.sym_end_i.value = packed.SYM_END.pack(valid=1, dir=self.end_drive)

            self.done_drive = None
            dut.group_done_i.value = 0
            bank_view = packed.unpack_pair(packed.BANK_CTRL, dut.bank_ctrl_o.value)
            kept = deque()
            while self.writes:
                write = self.writes.popleft()
                bank, slot, group, due = write
                if self.done_drive is not None or slot in self.held_slots or due > self.cycle:
                    kept.append(write)
                    continue
                if bank_view[bank]["state"] == WRITING and bank_view[bank]["slot"] == slot:
                    dut.group_done_i.value = packed.GROUP_DONE.pack(
                        valid=1, bank=bank, slot=slot, group=group)
                    self.done_drive = write
            self.writes = kept

    def _idle_inputs_keep_ctrl(self):
        dut = self.dut
        dut.cal_ctrl_i.value = 0
        dut.desc_push_i.value = 0
        dut.task_rsp_i.value = 0
        dut.group_done_i.value = 0
        dut.sym_req_i.value = 0
        dut.sym_end_i.value = 0

    def _direction_order(self):
        return (DL, UL) if self.rng.random() < 0.5 else (UL, DL)

    # ---- monitor -----------------------------------------------------------

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                continue

            # The design counts from the first cycle out of reset as from a
            # decision, and the model from the symbol take one cycle earlier,
            # so the model counts that first cycle too
            decided = self.model.decided
            if self.model.elapse(1):
                self.note("model records expire" + (", start of a pause" if decided else ""))
                self.model_expiries.append(self.cycle)
                if decided:
                    self.model_pause_starts.append(self.cycle)
            self._sample()

    def _sample(self):
        dut = self.dut
        status = packed.SEQ_STATUS.unpack(dut.status_o.value)
        push_rsp = packed.DESC_PUSH_RSP.unpack(dut.desc_push_rsp_o.value)
        task_req = packed.TASK_REQ.unpack(dut.task_req_o.value)
        task_ready = int(dut.task_rsp_i.value)
        abandon = packed.ABANDON.unpack(dut.abandon_o.value)
        bank_view = packed.unpack_pair(packed.BANK_CTRL, dut.bank_ctrl_o.value)
        sym_rsp = packed.SYM_RSP.unpack(dut.sym_rsp_o.value)
        take = packed.DESC_TAKE.unpack(dut.desc_take_o.value)

        # The first expiry after a decision starts a pause. The take response,
        # the answer and the expiry on abandon_o all come one cycle late.
        pause_start = bool(abandon["expire"]) and self.dut_decided
        if abandon["expire"]:
            self.dut_decided = False
        if sym_rsp["valid"]:
            self.dut_decided = True
        if take["valid"]:
            self.dut_takes.append((take["outcome"], take["seq"]))
            self.take_cycles.append(self.cycle)
            if pause_start:
                self.fail(f"descriptor {take['seq']} taken at the start of a pause")
        if abandon["forget"]:
            self.dut_forgets.append((self.cycle, abandon["forget_slot"]))

        # status pulses and errors
        for name in self.dut_pulses:
            self.dut_pulses[name] += status[name]
        if status["cal_take"]:
            # The register file clears the commit once the take is seen
            self.dut_cal_takes += 1
            self.cal_drive = dict(self.cal_drive, commit=0)
            self.note(f"cal take, count {status['cal_count']}")
        if status["err"]["valid"]:
            err = status["err"]
            self.dut_errors.append(control.ErrorEvent(err["code"], err["slot"], err["group"]))
        for bank in range(2):
            clear = bank_view[bank]["clear"]
            if clear and not self.last_clear[bank]:
                self.dut_clears[bank] += 1
            self.last_clear[bank] = clear
        if abandon["valid"]:
            self.dut_abandons.append(abandon["slot"])
            self._abandon_seen(abandon["slot"])
        if abandon["expire"]:
            self.dut_expiries.append(self.cycle)
            if pause_start:
                self.dut_pause_starts.append(self.cycle)

        # A renew comes with the clear of the bank just given to its slot
        cleared = [view["slot"] for view in bank_view if view["clear"]]
        if abandon["renew"]:
            self.dut_renews.append(abandon["slot"])
            if abandon["valid"]:
                self.fail(f"abandon and renew together, slot {abandon['slot']}")
            if cleared != [abandon["slot"]]:
                self.fail(f"renew of slot {abandon['slot']} with bank clears of slots {cleared}")
        elif cleared:
            self.fail(f"bank clear of slot {cleared} without a renew")

        # weight store side
        if self.done_drive is not None:
            bank, slot, group, _ = self.done_drive
            if not self.model.group_done(bank, slot, group):
                self.fail(f"group {group} of slot {slot} written into bank {bank}, "
                          f"which the model does not hold writing for that slot")
            self.done_drive = None

        # symbol end
        if self.end_drive is not None:
            request = self.open_symbols[self.end_drive].popleft()
            self.model.sym_end(self.end_drive)
            self.note(f"end {control.DIR_NAME[self.end_drive]}")
            request["done"].set()
            self.end_drive = None

        # descriptor push
        if self.push_drive is not None:
            descriptor = self.push_drive
            if push_rsp["ready"]:
                self.note(f"push slot {descriptor.slot} groups {descriptor.first_group}.."
                          f"{descriptor.last_group} eos {int(descriptor.end_of_slot)} "
                          f"counts {descriptor.num_dl_symbols}/{descriptor.num_ul_symbols}")
                self.pushes.append((self.cycle, descriptor.slot, self._fresh(descriptor.slot)))
                if not self.model.push(descriptor):
                    self.fail("queue took a descriptor while the model queue is full")
                _, event = self.push_pending.popleft()
                event.set()
            else:
                self.fail("push refused after ready was seen")
        self.push_ready = push_rsp["ready"] and self.push_drive is None

        # task handshake
        if task_req["valid"] and task_ready:
            self._task(task_req["task_info"])

        # symbol request and answer
        if self.sym_drive is not None and sym_rsp["ready"]:
            request = self.sym_drive
            self.sym_queue[request["direction"]].popleft()
            decision = self.model.sym_start(request["direction"], request["slot"])
            self.decision_cycles.append(self.cycle)
            request["decision"] = decision
            request["answered_flag"] = False
            self.note(f"symbol {control.DIR_NAME[decision.direction]} slot {decision.slot}: "
                      f"bank {decision.bank} serving {decision.serving_slot} late {decision.late} "
                      f"stale {decision.stale} excess {decision.excess}")
            self.open_symbols[request["direction"]].append(request)
            self.sym_waiting.append(request)
            self.sym_drive = None
        elif sym_rsp["ready"]:
            self.fail("sym_rsp ready without a request")
        if sym_rsp["valid"]:
            self._answer(sym_rsp)

        self._collect_model()
        self._invariants(bank_view)

    def _fresh(self, slot):
        """Neither stream of the model has started the slot or a later one."""
        for direction in (DL, UL):
            current = self.model.streams[direction].slot
            if current is not None and not control.slot_later(slot, current):
                return False
        return True

    def _abandon_seen(self, slot):
        # Tasks of the slot may still leave until the design's own abandon
        if self.dut_abandons.count(slot) >= self.model_abandons.count(slot):
            self.abandoned_unseen.discard(slot)

    def _task(self, info):
        slot, group = info["slot"], info["group"]
        self.cal_seen.append((slot, group, info["cal"]))
        self.tasks_seen.append((slot, group, info["order_start"]))
        if slot in self.abandoned_unseen:
            self.log.info("task %d/%d between the late decision and abandon_o", slot, group)
            # A take that leaves here reaches the ingest, which passes it on
            if info["cal"]["take"]:
                if self.cal.carry:
                    self.cal.carry = False
                elif self.cal.take[info["bank"]]:
                    self.cal.take[info["bank"]] = False
                else:
                    self.fail(f"task slot {slot} group {group} carries a take not expected")
            return
        if slot in self.withdrawn:
            self.fail(f"task of slot {slot} group {group} dispatched after its slot was abandoned")
            return
        expected = self.model.task_dispatched()
        if expected is None:
            self.fail(f"unexpected task slot {slot} group {group}")
            return
        if (slot, group) != (expected.slot, expected.group):
            self.fail(f"task slot {slot} group {group}, expected slot {expected.slot} "
                      f"group {expected.group}")
            return
        bank = info["bank"]
        if expected.bank != bank:
            self.fail(f"task slot {slot} group {group} into bank {bank}, "
                      f"expected bank {expected.bank}")
        if info["order_start"] != int(expected.order_start):
            self.fail(f"task slot {slot} group {group} order start {info['order_start']}, "
                      f"expected {int(expected.order_start)}")
        for name in ("own_mask", "null_mask", "dl_reg", "ul_noise"):
            if info[name] != getattr(expected, name):
                self.fail(f"task slot {slot} group {group} {name} {info[name]:#x}, "
                          f"expected {getattr(expected, name):#x}")
        active = [user for user in range(16) if expected.own_mask >> user & 1]
        for user in active:
            if info["layer_map"][user] != expected.layer_map[user]:
                self.fail(f"task slot {slot} group {group} lane of user {user}")
        self._task_cal(slot, group, expected.bank, info["cal"])
        delay = self.rng.randint(*self.done_delay)
        self.writes.append((bank, slot, group, self.cycle + delay))

    def _task_cal(self, slot, group, bank, cal):
        binding = (cal["row"], cal["enable"], cal["count"])
        if binding != self.cal.banks[bank]:
            self.fail(f"task slot {slot} group {group} binding (row, enable, count) {binding}, "
                      f"expected {self.cal.banks[bank]} of bank {bank}")
        take = bool(self.cal.first[bank] and self.cal.take[bank])
        if cal["take"] != take:
            self.fail(f"task slot {slot} group {group} take {cal['take']}, expected {int(take)}")
        self.cal.first[bank] = False
        self.cal.take[bank] = False

    def _answer(self, rsp):
        if not self.sym_waiting:
            self.fail("sym_rsp valid without an open request")
            return
        request = self.sym_waiting.popleft()
        request["answered_flag"] = True
        request["answer_cycle"] = self.cycle
        decision = request["decision"]
        where = f"{control.DIR_NAME[decision.direction]} symbol of slot {decision.slot}"
        if decision.stale:
            if not rsp["stale"] or rsp["bank_valid"]:
                self.fail(f"{where}: expected stale, got {rsp}")
        elif decision.bank is None:
            if rsp["bank_valid"]:
                self.fail(f"{where}: expected zero output, got bank {rsp['bank']}")
        else:
            expected = decision.bank
            if not rsp["bank_valid"] or rsp["bank"] != expected or rsp["stale"]:
                self.fail(f"{where}: expected bank {expected} (slot {decision.serving_slot}), "
                          f"got {rsp}")
        if "answered" in request:
            request["answered"].set()

    def _collect_model(self):
        for event in self.model.take_events():
            kind = event[0]
            if kind != "reject":
                self.note("model " + " ".join(str(item) for item in event))
            if kind == "take":
                sequence = len(self.model_takes) % (1 << packed.DESC_SEQ_W)
                self.model_takes.append((event[2], sequence))
            elif kind == "error":
                self.model_errors.append(event[1])
                if event[1].code == control.ERR_LATE_JOB:
                    self.model_pulses["late_job"] += 1
                if event[1].code == control.ERR_DESC_REJECT:
                    self.model_pulses["desc_reject"] += 1
            elif kind == "complete":
                self.model_pulses["slot_ready"] += 1
            elif kind == "assign":
                self.model_clears[event[1]] += 1
                self.model_renews.append(event[2])
                self.withdrawn.discard(event[2])
                self.cal.assign(event[1])
            elif kind == "swap":
                self.model_pulses["dl_swap" if event[1] == DL else "ul_swap"] += 1
            elif kind == "abandon":
                self.model_abandons.append(event[1])
                self.withdrawn.add(event[1])
                self.cal.abandon(event[2])
                if self.model_abandons.count(event[1]) > self.dut_abandons.count(event[1]):
                    self.abandoned_unseen.add(event[1])
            elif kind == "reject":
                self.note(f"model rejects slot {event[1].slot} groups {event[1].first_group}.."
                          f"{event[1].last_group}: {event[2]}")

    def _invariants(self, bank_view):
        level = packed.DESC_PUSH_RSP.unpack(self.dut.desc_push_rsp_o.value)["level"]
        banks = [(view["state"], view["slot"]) for view in bank_view] + [level]
        if banks != self.last_banks:
            self.note(f"design banks {banks[:2]} level {level} (model {self.model.queue_level})")
            self.last_banks = banks

        # Banks that an open symbol reads must stay complete with their slot
        for direction in (DL, UL):
            for request in self.open_symbols[direction]:
                decision = request["decision"]
                if decision is None or decision.bank is None or decision.excess:
                    continue
                bank = decision.bank
                view = bank_view[bank]
                if view["state"] != COMPLETE or view["slot"] != decision.serving_slot or view["clear"]:
                    self.fail(f"bank {bank} changed to {view} while a "
                              f"{control.DIR_NAME[direction]} symbol of slot {decision.slot} "
                              f"reads it for slot {decision.serving_slot}")

        # Banks that the model still holds for a stream must not be released early
        for index, bank in enumerate(self.model.banks):
            if bank.state != COMPLETE:
                continue
            if not any(self.model.serving(direction, index) for direction in (DL, UL)):
                continue
            view = bank_view[index]
            if view["state"] != COMPLETE or view["slot"] != bank.slot:
                self.fail(f"bank {index} left complete slot {bank.slot} "
                          f"while a stream still uses it ({view})")

    # ---- settle and compare ------------------------------------------------

    def busy(self):
        return bool(self.model.pending_tasks or self.push_pending or self.sym_drive
                    or self.done_drive or self.end_drive
                    or any(self.sym_queue[d] for d in (DL, UL))
                    or any(w[1] not in self.held_slots for w in self.writes))

    async def settle(self, quiet=24, limit=4000):
        """Wait until the expected tasks and group writes are through and nothing
        has happened for ``quiet`` cycles, then compare with the model."""
        waited = calm = 0
        while calm < quiet:
            await RisingEdge(self.dut.clk)
            calm = 0 if self.busy() else calm + 1
            waited += 1
            if waited > limit:
                self.fail(f"no progress: {len(self.model.pending_tasks)} tasks expected, next "
                          f"{self.model.pending_tasks[0] if self.model.pending_tasks else None}")
                break
        self.compare()
        self.check()

    def compare(self):
        dut = self.dut
        status = packed.SEQ_STATUS.unpack(dut.status_o.value)
        bank_view = packed.unpack_pair(packed.BANK_CTRL, dut.bank_ctrl_o.value)
        model = self.model

        for index, bank in enumerate(model.banks):
            view = bank_view[index]
            if view["state"] != bank.state:
                self.fail(f"bank {index} state {control.STATE_NAME.get(view['state'])}, "
                          f"expected {control.STATE_NAME[bank.state]} (slot {bank.slot})")
            elif bank.state != control.FREE and view["slot"] != bank.slot:
                self.fail(f"bank {index} slot {view['slot']}, expected {bank.slot}")
            if status["bank_state"][index] != view["state"]:
                self.fail(f"status bank_state[{index}] differs from bank_ctrl_o")
            if bank.state != control.FREE and status["bank_slot"][index] != bank.slot:
                self.fail(f"status bank_slot[{index}] {status['bank_slot'][index]}, "
                          f"expected {bank.slot}")

        if status["queue_level"] != model.queue_level:
            self.fail(f"queue level {status['queue_level']}, expected {model.queue_level}")
        level = packed.DESC_PUSH_RSP.unpack(dut.desc_push_rsp_o.value)["level"]
        if level != model.queue_level:
            self.fail(f"desc_push_rsp level {level}, expected {model.queue_level}")

        for direction, prefix in ((DL, "dl"), (UL, "ul")):
            stream = model.streams[direction]
            if stream.slot is None:
                if status[f"{prefix}_bank_valid"]:
                    self.fail(f"{prefix} bank valid before any symbol")
                continue
            if status[f"{prefix}_slot"] != stream.slot:
                self.fail(f"{prefix}_slot {status[prefix + '_slot']}, expected {stream.slot}")
            if model.finished(direction, stream.slot):
                continue
            valid = stream.bank is not None
            if status[f"{prefix}_bank_valid"] != int(valid) or \
                    (valid and status[f"{prefix}_bank"] != stream.bank):
                self.fail(f"{prefix} bank valid {status[prefix + '_bank_valid']} bank "
                          f"{status[prefix + '_bank']}, expected "
                          f"{stream.bank if valid else None}")

        self._compare_cal(status)

        for name, count in self.model_pulses.items():
            if self.dut_pulses[name] != count:
                self.fail(f"{name} pulses {self.dut_pulses[name]}, expected {count}")

        if self.dut_clears != self.model_clears:
            self.fail(f"bank clears {self.dut_clears}, expected {self.model_clears}")

        # A race of a drop with a late decision can swap the order of their abandons
        seen, expected = self.dut_abandons, self.model_abandons
        if not self.ordered_abandons:
            seen, expected = sorted(seen), sorted(expected)
        if seen != expected:
            self.fail(f"abandoned slots {self.dut_abandons}, expected {self.model_abandons}")

        if self.dut_renews != self.model_renews:
            self.fail(f"renewed slots {self.dut_renews}, expected {self.model_renews}")

        # Each expiry reaches the ingest on abandon_o in the next cycle
        expected = [cycle + 1 for cycle in self.model_expiries if cycle < self.cycle]
        if self.dut_expiries != expected:
            self.fail(f"expiries on abandon_o in cycles {self.dut_expiries}, expected {expected}")
        expected = [cycle + 1 for cycle in self.model_pause_starts if cycle < self.cycle]
        if self.dut_pause_starts != expected:
            self.fail(f"starts of a pause in cycles {self.dut_pause_starts}, expected {expected}")

        # Take responses in push order, with the reason of every rejection
        if self.dut_takes != self.model_takes:
            first = next((index for index, (seen, want) in
                          enumerate(zip(self.dut_takes, self.model_takes)) if seen != want),
                         min(len(self.dut_takes), len(self.model_takes)))
            self.fail(f"{len(self.dut_takes)} take responses, expected "
                      f"{len(self.model_takes)}; first difference at take {first}: "
                      f"{self.dut_takes[first:first + 1]} expected "
                      f"{self.model_takes[first:first + 1]}")

        self._compare_forgets()
        self._compare_errors()

    def _compare_forgets(self):
        """A forget names the slot of a push one cycle before it. A push of a slot
        that neither stream has started, or a later one, is forgotten. The
        streams of the model move at the answer and those of the design some
        cycles later, so pushes near a decision or an expiry are not judged."""
        pushed = {cycle: slot for cycle, slot, _ in self.pushes}
        for cycle, slot in self.dut_forgets:
            if pushed.get(cycle - 1) != slot:
                self.fail(f"forget of slot {slot} in cycle {cycle} without a push of it")
        forgotten = set(self.dut_forgets)
        for cycle, slot, fresh in self.pushes:
            if cycle + 1 > self.cycle:
                continue
            if any(0 <= cycle - decided <= 6 for decided in self.decision_cycles):
                continue
            if any(abs(cycle - expired) <= 1 for expired in self.model_expiries):
                continue
            if ((cycle + 1, slot) in forgotten) != fresh:
                self.fail(f"push of slot {slot} in cycle {cycle}: forget "
                          f"{int(not fresh)}, expected {int(fresh)}")

    def _compare_cal(self, status):
        if self.dut_cal_takes != self.cal.takes:
            self.fail(f"cal_take pulses {self.dut_cal_takes}, expected {self.cal.takes}")
        if status["cal_count"] != self.cal.count:
            self.fail(f"cal_count {status['cal_count']}, expected {self.cal.count}")
        for direction, prefix in ((DL, "dl"), (UL, "ul")):
            stream = self.model.streams[direction]
            name = f"{prefix}_cal_count"
            if stream.slot is not None and self.model.finished(direction, stream.slot):
                continue
            expected = 0 if stream.bank is None else self.cal.banks[stream.bank][2]
            if status[name] != expected:
                self.fail(f"{name} {status[name]}, expected {expected}")

    def _compare_errors(self):
        def key(event):
            return (event.code, event.slot, event.group)

        seen = sorted(self.dut_errors, key=key)
        expected = sorted(self.model_errors, key=key)
        if seen != expected:
            self.fail("error events " + ", ".join(map(str, seen)) + " expected "
                      + ", ".join(map(str, expected)))

    async def finish(self):
        await self.settle()
        self.check()
        self.stop()
