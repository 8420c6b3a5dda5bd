# ============================================================================
# top_bench.py
# Slot scenarios and bank scoreboard on ivm_top
# ============================================================================

import random
from dataclasses import dataclass

from cocotb.triggers import RisingEdge

from common import regmap
from common.descriptor import Descriptor
from common.env import GROUP_SC, IvmEnv, unpack_iq
from model import control
from model.control import COMPLETE, DL

# Row exponent of the signature channel, chosen so that both weight sets give
# outputs far from zero with full-scale input samples
SIGNATURE_ROW_EXP = -12
SIGNATURE_VALUE   = complex(9000, -4000)
INPUT_AMPLITUDE   = 9000


class ScoreboardError(AssertionError):
    pass


@dataclass
class SlotPlan:
    """One slot of a scenario. Own user ``user`` has a channel that is non-zero on
    ``antenna`` only and is mapped to stream lane ``lane``, so the serving slot
    of every output subcarrier can be told from where it is non-zero. A second
    layer (``second`` = (user, antenna, lane)) gives groups of two rows."""

    slot: int
    antenna: int
    lane: int
    user: int
    dl_symbols: int
    ul_symbols: int
    second: tuple = None

    @property
    def layers(self):
        first = [(self.user, self.antenna, self.lane)]
        return first + ([self.second] if self.second else [])

    @property
    def own_mask(self):
        mask = 0
        for user, _, _ in self.layers:
            mask |= 1 << user
        return mask


class TopBench:
    def __init__(self, dut, seed=1, group_active=4, bus_period_ps=None, sink_ready=0.8,
                 source_gap=0.1):
        options = {} if bus_period_ps is None else {"bus_period_ps": bus_period_ps}
        self.env = IvmEnv(dut, seed=seed, sink_ready=sink_ready, source_gap=source_gap,
                          **options)
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed + 1000)
        self.regs = control.RegisterModel()
        self.model = control.ControlModel(num_group=self.env.cfg["NUM_GROUP"],
                                          num_layer=self.env.num_layer, regs=self.regs)
        self.ingest = control.IngestModel(regs=self.regs)
        self.group_active = group_active
        self.plans = {}
        self.muted = {}
        self.outcomes_seen = 0
        self.checked_symbols = 0
        self.model_cycle = 0

    # ---- setup -------------------------------------------------------------

    async def start(self, enable=True):
        await self.env.start()
        self.model_cycle = self.env.cycle
        await self.configure(enable)

    async def configure(self, enable=True):
        await self.env.write("GROUP_ACTIVE", self.group_active)
        await self.env.write("IRQ_ENABLE", 0xF)
        self.regs.irq_enable = 0xF
        if enable:
            await self.set_enable(True)

    async def set_enable(self, value):
        await self.env.write("CTRL", int(value))
        self.advance_model()
        self.model.set_enable(value)
        self._forward_tasks()

    def core_reset_model(self):
        self.model.reset()
        self.ingest.reset()
        self.muted = {}
        self.outcomes_seen = 0
        self.model_cycle = self.env.cycle

    def advance_model(self):
        """Hand the core cycles since the last call to the model, for SLOT_TIMEOUT."""
        self.model.elapse(self.env.cycle - self.model_cycle)
        self.model_cycle = self.env.cycle
        self._forward_tasks()

    async def set_slot_timeout(self, value):
        await self.env.write("SLOT_TIMEOUT", value)
        self.advance_model()
        self.model.write_slot_timeout(value)

    # ---- slot plans --------------------------------------------------------

    def plan(self, slot, dl_symbols, ul_symbols, antenna=None, lane=None, user=None,
             two_layers=False):
        slot %= 256
        num_ant = self.env.num_ant
        plan = SlotPlan(
            slot=slot,
            antenna=(3 * slot + 1) % num_ant if antenna is None else antenna,
            lane=(5 * slot + 2) % 16 if lane is None else lane,
            user=slot % self.env.num_layer if user is None else user,
            dl_symbols=dl_symbols,
            ul_symbols=ul_symbols,
        )
        if two_layers:
            plan.second = ((plan.user + 1) % self.env.num_layer, (plan.antenna + 5) % num_ant,
                           (plan.lane + 7) % 16)
        self.plans[slot] = plan
        return plan

    def descriptor(self, plan, first, last, eos=False, **changes):
        layer_map = list(range(16))
        for user, _, lane in plan.layers:
            other = layer_map.index(lane)
            layer_map[other], layer_map[user] = layer_map[user], layer_map[other]
        desc = Descriptor(slot=plan.slot, first_group=first, last_group=last,
                          own_mask=plan.own_mask, end_of_slot=eos, dl_reg=0x40, ul_noise=0x40,
                          layer_map=layer_map, num_dl_symbols=plan.dl_symbols,
                          num_ul_symbols=plan.ul_symbols)
        for name, value in changes.items():
            setattr(desc, name, value)
        return desc

    # ---- descriptors -------------------------------------------------------

    async def push(self, desc, expect_resp=0):
        resp = await self.env.push_descriptor(desc, expect_resp=expect_resp)
        self.advance_model()
        accepted = self.model.push(desc)
        if accepted != (resp == 0):
            raise ScoreboardError(f"DESC_PUSH answered {resp}, the model queue "
                                  f"{'took' if accepted else 'refused'} the descriptor")
        self._forward_tasks()
        return resp

    async def push_slot(self, plan, ranges=None):
        """Push the descriptors of a slot; ``ranges`` lists (first, last) pairs."""
        ranges = ranges or [(0, self.group_active - 1)]
        for index, (first, last) in enumerate(ranges):
            await self.push(self.descriptor(plan, first, last, eos=index == len(ranges) - 1))

    def _forward_tasks(self):
        # Abandons, discards, renewals, forgets and expiries go first, in their
        # order. A task still pending after an abandon was dispatched after
        # it, because the abandon drops the pending tasks of its slot, and a
        # slot given a bank is renewed no later than its first task is handed
        # over.
        for event in self.model.take_events():
            if event[0] == "abandon":
                self.ingest.abandon(event[1])
            elif event[0] == "assign":
                self.ingest.renew(event[2])
            elif event[0] == "forget":
                self.ingest.forget(event[1])
            elif event[0] == "expire":
                self.ingest.expire()
        while True:
            task = self.model.task_dispatched()
            if task is None:
                break
            self.ingest.dispatch(task.slot, task.group, task.order_start)
        self._collect_outcomes()

    # ---- channel estimates -------------------------------------------------

    def rows(self, plan):
        rows, exponents = {}, {}
        for user, antenna, _ in plan.layers:
            values = [0j] * self.env.num_ant
            values[antenna] = SIGNATURE_VALUE
            rows[("u", user)] = values
            exponents[("u", user)] = SIGNATURE_ROW_EXP
        return rows, exponents

    def send_group(self, plan, group, corrupt=None, slot=None, expect=True):
        """Send one channel group and classify it with the ingest model."""
        rows, exponents = self.rows(plan)
        slot = plan.slot if slot is None else slot
        self.env.chan.send_group(slot, group, 0, plan.own_mask, rows=rows, row_exp=exponents,
                                 corrupt=corrupt)
        if not expect:
            return []
        outcomes = self.ingest.arrive(slot, group, well_formed=not corrupt)
        self._collect_outcomes()
        return outcomes

    def _collect_outcomes(self):
        for outcome in self.ingest.outcomes[self.outcomes_seen:]:
            if outcome.kind == "muted":
                self.muted.setdefault(outcome.slot, set()).add(outcome.group)
        self.outcomes_seen = len(self.ingest.outcomes)

    async def send_estimates(self, plan, groups=None, corrupt=None):
        groups = range(self.group_active) if groups is None else groups
        corrupt = corrupt or {}
        for group in groups:
            self.send_group(plan, group, corrupt.get(group))
        await self.env.chan_source.wait_idle()

    async def wait_complete(self, slot, timeout=100000):
        """Wait until the bank of the slot shows it complete, or already handed on
        to a later slot, then mark the groups of the slot written in the model."""
        slot %= 256
        record = self.model.slot(slot)
        bank = record.bank
        if bank is None:
            raise ScoreboardError(f"model holds no bank for slot {slot}")
        waited = 0
        while True:
            status = await self.env.read("STATUS")
            slots = await self.env.read("SLOT_STATUS")
            state = regmap.field("STATUS", f"BANK{bank}_STATE", status)
            held = regmap.field("SLOT_STATUS", f"BANK{bank}_SLOT", slots)
            # A slot with no symbols left to carry is released as soon as it completes
            if held == slot and state in (COMPLETE, control.FREE) or control.slot_later(held, slot):
                break
            waited += 1
            if waited * 200 > timeout:
                raise ScoreboardError(f"slot {slot} never completed in bank {bank} "
                                      f"(STATUS {status:#x}, SLOT_STATUS {slots:#x})")
            await self.env.core_cycles(200)
        self.advance_model()
        for group in record.accepted_groups:
            self.model.group_done(bank, slot, group)
        self._forward_tasks()
        if self.model.banks[bank].state != COMPLETE and self.model.slot(slot).bank is not None:
            raise ScoreboardError(f"model bank {bank} not complete after slot {slot} was written")

    async def check_banks(self):
        """Compare the queue level and the state and slot of each bank with the model."""
        status = await self.env.read("STATUS")
        slots = await self.env.read("SLOT_STATUS")
        wrong = []
        level = regmap.field("STATUS", "QUEUE_LEVEL", status)
        if level != self.model.queue_level:
            wrong.append(f"queue level {level} (expected {self.model.queue_level})")
        for index, (state, slot) in enumerate(self.model.bank_states()):
            seen = regmap.field("STATUS", f"BANK{index}_STATE", status)
            held = regmap.field("SLOT_STATUS", f"BANK{index}_SLOT", slots)
            if seen != state or (state != control.FREE and held != slot):
                wrong.append(f"bank {index} {control.STATE_NAME.get(seen, seen)} slot {held} "
                             f"(expected {control.STATE_NAME[state]} slot {slot})")
        if wrong:
            raise ScoreboardError(", ".join(wrong))

    async def settle_banks(self, skip=()):
        """Wait for every bank that the model holds writing, except for the slots in
        ``skip``, so that completion is known before the next symbol decision."""
        while True:
            writing = [bank.slot for bank in self.model.banks
                       if bank.state == control.WRITING and bank.slot not in skip]
            if not writing:
                return
            await self.wait_complete(writing[0])

    # ---- symbols -----------------------------------------------------------

    def _layer_beats(self, slot):
        beats = []
        for _ in range(self.group_active * GROUP_SC):
            lanes = [complex(self.rng.randint(-INPUT_AMPLITUDE, INPUT_AMPLITUDE),
                             self.rng.randint(-INPUT_AMPLITUDE, INPUT_AMPLITUDE))
                     for _ in range(16)]
            for lane in range(16):
                if abs(lanes[lane].real) < 2000:
                    lanes[lane] = complex(INPUT_AMPLITUDE, lanes[lane].imag)
            beats.append(lanes)
        return self.env.layer_symbol(slot, beats)

    def _ant_beats(self, slot):
        samples = []
        for _ in range(self.group_active * GROUP_SC):
            values = [complex(self.rng.choice([-1, 1]) * self.rng.randint(4000, INPUT_AMPLITUDE),
                              self.rng.randint(-INPUT_AMPLITUDE, INPUT_AMPLITUDE))
                      for _ in range(self.env.num_ant)]
            samples.append(values)
        return self.env.ant_symbol(slot, samples)

    async def symbol(self, direction, slot, timeout=200000):
        """Send one symbol, wait for its output and check it. Returns the decision."""
        slot %= 256
        env = self.env
        self.advance_model()
        decision = self.model.sym_start(direction, slot)
        self.log.debug("symbol %s: %s", control.DIR_NAME[direction], decision)
        self._forward_tasks()
        length = self.group_active * GROUP_SC
        if direction == DL:
            before = env.ant_sink.symbol_count()
            env.layer_source.send(self._layer_beats(slot))
            done = lambda: env.ant_sink.symbol_count() > before and all(
                len(symbols[before]["beats"]) >= length for symbols in env.ant_sink.symbols)
        else:
            before = len(env.layer_sink.symbols)
            env.ant_source.send(self._ant_beats(slot))
            done = lambda: len(env.layer_sink.symbols) > before and \
                len(env.layer_sink.symbols[before]["beats"]) >= length
        waited = 0
        while not done():
            await RisingEdge(self.dut.clk)
            waited += 1
            if waited > timeout:
                raise ScoreboardError(f"{control.DIR_NAME[direction]} symbol of slot {slot} "
                                      f"did not come out")
        await env.core_cycles(4)
        self.advance_model()
        self.model.sym_end(direction)
        self._forward_tasks()
        if direction == DL:
            self.check_downlink(decision, [symbols[before] for symbols in env.ant_sink.symbols])
        else:
            self.check_uplink(decision, env.layer_sink.symbols[before])
        self.checked_symbols += 1
        return decision

    def _served_groups(self, decision):
        if decision.bank is None:
            return None, set()
        slot = decision.serving_slot
        record = self.model.slot(slot)
        muted = self.muted.get(slot, set())
        return self.plans.get(slot), set(record.accepted_groups) - muted

    def check_downlink(self, decision, per_port):
        plan, live = self._served_groups(decision)
        name = f"downlink symbol of slot {decision.slot}"
        length = self.group_active * GROUP_SC
        for port, symbol in enumerate(per_port):
            if symbol["slot"] != decision.slot:
                raise ScoreboardError(f"{name}: port {port} carries slot {symbol['slot']}")
            beats = symbol["beats"]
            if len(beats) != length or not beats[-1].last or any(b.last for b in beats[:-1]):
                raise ScoreboardError(f"{name}: port {port} has {len(beats)} beats")
            for index, beat in enumerate(beats):
                group = index // GROUP_SC
                samples = unpack_iq(beat.data, 8)
                for lane, value in enumerate(samples):
                    antenna = 8 * port + lane
                    signature = plan is not None and group in live and \
                        antenna in [layer[1] for layer in plan.layers]
                    if signature and value == 0:
                        raise ScoreboardError(
                            f"{name}: antenna {antenna} subcarrier {index} is zero, expected "
                            f"the weights of slot {decision.serving_slot}")
                    if not signature and value != 0:
                        raise ScoreboardError(
                            f"{name}: antenna {antenna} subcarrier {index} group {group} is "
                            f"{value}, expected zero (serving slot {decision.serving_slot}, "
                            f"signature antenna {plan.antenna if plan else None})")

    def check_uplink(self, decision, symbol):
        plan, live = self._served_groups(decision)
        name = f"uplink symbol of slot {decision.slot}"
        beats = symbol["beats"]
        length = self.group_active * GROUP_SC
        if symbol["slot"] != decision.slot:
            raise ScoreboardError(f"{name}: output carries slot {symbol['slot']}")
        if len(beats) != length or not beats[-1].last or any(b.last for b in beats[:-1]):
            raise ScoreboardError(f"{name}: {len(beats)} beats")
        for index, beat in enumerate(beats):
            group = index // GROUP_SC
            samples = unpack_iq(beat.data, 16)
            for lane, value in enumerate(samples):
                signature = plan is not None and group in live and \
                    lane in [layer[2] for layer in plan.layers]
                if signature and value == 0:
                    raise ScoreboardError(
                        f"{name}: lane {lane} subcarrier {index} is zero, expected the "
                        f"weights of slot {decision.serving_slot}")
                if not signature and value != 0:
                    raise ScoreboardError(
                        f"{name}: lane {lane} subcarrier {index} group {group} is {value}, "
                        f"expected zero (serving slot {decision.serving_slot}, signature lane "
                        f"{plan.lane if plan else None})")
            if index < length - 1 and beat.user >> 16:
                raise ScoreboardError(f"{name}: SINR bits set before tlast")

    # ---- registers ---------------------------------------------------------

    async def check_error_registers(self):
        """Compare ERR_STATUS, ERR_COUNT, ERR_FIRST and the control counters with the model."""
        expected = {
            "ERR_STATUS": self.regs.err_status,
            "ERR_COUNT": self.regs.err_count,
            "ERR_FIRST": self.regs.err_first_word,
            "CNT_LATE_JOB": self.regs.counters["CNT_LATE_JOB"],
            "CNT_DESC_REJECT": self.regs.counters["CNT_DESC_REJECT"],
            "CNT_GROUP_MALFORMED": self.regs.counters["CNT_GROUP_MALFORMED"],
            "IRQ_STATUS": self.regs.irq_status,
        }
        wrong = []
        for name, value in expected.items():
            seen = await self.env.read(name)
            if seen != value:
                wrong.append(f"{name} {seen:#x} (expected {value:#x})")
        if int(self.dut.irq.value) != int(self.regs.irq):
            wrong.append(f"irq {int(self.dut.irq.value)} (expected {int(self.regs.irq)})")
        if wrong:
            raise ScoreboardError(", ".join(wrong) + "; model events: "
                                  + ", ".join(str(event) for event in self.regs.log))
