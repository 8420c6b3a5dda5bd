# ============================================================================
# engine_bench.py
# Slot stimulus and expected outputs for the top level
# ============================================================================

from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from common.descriptor import Descriptor
from common.env import Beat, pack_iq, symbol_tuser
from model import numerics as num
from model import reference as ref

GROUP_SC = 48


# ----------------------------------------------------------------------------
# Groups
# ----------------------------------------------------------------------------

class PlanTerms:
    """Terms, users and own rows that every group plan derives from its fields."""

    # Descriptor terms carry 16 fraction bits
    @property
    def alpha(self):
        return self.dl_reg / 65536.0

    @property
    def sigma2(self):
        return self.ul_noise / 65536.0

    @property
    def computed(self):
        return self.weights is not None and not self.weights.muted and bool(self.users)

    @property
    def users(self):
        return num.active_users(self.own_mask)

    def chan_rows(self):
        rows = {}
        exps = {}
        for user, (re, im), exponent in zip(self.users, self.mantissa, self.row_exp):
            rows[("u", user)] = [complex(int(a), int(b)) for a, b in zip(re, im)]
            exps[("u", user)] = exponent
        return rows, exps


@dataclass
class GroupPlan(PlanTerms):
    group: int
    own_mask: int
    layer_map: list
    dl_reg: int
    ul_noise: int
    mantissa: list
    row_exp: list
    channel: np.ndarray
    noise_var: float = 0.0
    muted: bool = False
    weights: num.GroupWeights = None
    label: str = ""


def rayleigh_mantissa(rng, layers, num_ant, rms, max_cond=30.0):
    channel = ref.rayleigh_channel(rng, layers, num_ant, max_cond)
    scaled = channel * rms
    re = np.clip(np.round(scaled.real), -32767, 32767).astype(np.int64)
    im = np.clip(np.round(scaled.imag), -32767, 32767).astype(np.int64)
    return [(re[k], im[k]) for k in range(layers)]


def true_channel(mantissa, row_exp):
    return np.array([(re + 1j * im) * 2.0 ** exponent
                     for (re, im), exponent in zip(mantissa, row_exp)])


def descriptor_term(value):
    return int(min(max(round(value * 65536.0), 0), 0xFFFFFFFF))


def plan_group(rng, group, own_mask, layer_map, num_ant, rms=4096.0, row_exp=None,
               dl_reg=None, ul_noise=None, snr_db=20.0, zero_users=(), label=""):
    """Rayleigh rows of one group; the terms default to the matched MMSE values."""
    layers = bin(own_mask).count("1")
    mantissa = rayleigh_mantissa(rng, layers, num_ant, rms)
    for index in zero_users:
        mantissa[index] = (np.zeros(num_ant, dtype=np.int64),) * 2
    if row_exp is None:
        row_exp = [int(e) for e in rng.integers(-13, -10, size=layers)]
    channel = true_channel(mantissa, row_exp)
    noise_var = rms ** 2 * np.mean(4.0 ** np.array(row_exp)) * 10 ** (-snr_db / 10)
    if ul_noise is None:
        ul_noise = descriptor_term(noise_var)
    if dl_reg is None:
        dl_reg = descriptor_term(noise_var * layers)
    return GroupPlan(group=group, own_mask=own_mask, layer_map=list(layer_map),
                     dl_reg=dl_reg, ul_noise=ul_noise, mantissa=mantissa,
                     row_exp=list(row_exp), channel=channel, noise_var=noise_var,
                     label=label)


def compute_weights(plan, pivot_floor, dl_power_limit):
    # Own rows only, where the ingest has a single block
    rows, group_exp = num.normalize_group(plan.mantissa, plan.row_exp)
    plan.weights = num.engine_group(plan.own_mask, plan.layer_map, plan.dl_reg, plan.ul_noise,
                                    dict(zip(plan.users, rows)), group_exp, pivot_floor,
                                    dl_power_limit, muted=plan.muted)
    return plan.weights


def descriptors(slot, plans, num_dl_symbols, num_ul_symbols):
    """One descriptor per run of groups that share mask, terms and layer map."""
    result = []
    start = 0
    for index in range(1, len(plans) + 1):
        if index < len(plans) and same_job(plans[start], plans[index]):
            continue
        first = plans[start]
        result.append(Descriptor(slot=slot, first_group=first.group,
                                 last_group=plans[index - 1].group, own_mask=first.own_mask,
                                 dl_reg=first.dl_reg, ul_noise=first.ul_noise,
                                 layer_map=first.layer_map))
        start = index
    result[-1].end_of_slot = True
    result[-1].num_dl_symbols = num_dl_symbols
    result[-1].num_ul_symbols = num_ul_symbols
    return result


def same_job(a, b):
    return (a.own_mask, a.dl_reg, a.ul_noise, a.layer_map) == \
        (b.own_mask, b.dl_reg, b.ul_noise, b.layer_map)


# ----------------------------------------------------------------------------
# Slot runner
# ----------------------------------------------------------------------------

class SlotRun:
    """One slot on ivm_top: descriptors, estimates, completion and group starts."""

    def __init__(self, env, slot, plans, num_groups):
        self.env = env
        self.slot = slot
        self.plans = plans
        self.num_groups = num_groups
        self.group_cycles = []
        self.last_estimate = None
        self.ready_cycle = None
        self.sent_before = 0

    def descriptors(self, dl_symbols, ul_symbols):
        return descriptors(self.slot, self.plans, dl_symbols, ul_symbols)

    def send_group(self, plan):
        rows, exponents = plan.chan_rows()

        # A group sent without one of its rows is malformed, so the ingest mutes it
        corrupt = {"missing_row": ("u", plan.users[-1])} if plan.muted else None
        return self.env.chan.send_group(self.slot, plan.group, 0, plan.own_mask, rows=rows,
                                        row_exp=exponents, corrupt=corrupt)

    async def watch_chan(self, beats_per_group):
        """Cycle of every accepted group start and of the last estimate beat."""
        env = self.env
        bounds = np.cumsum([0] + beats_per_group[:-1]).tolist()
        total = sum(beats_per_group)
        while True:
            await FallingEdge(env.dut.clk)
            sent = env.chan_source.sent - self.sent_before
            while bounds and sent > bounds[0]:
                self.group_cycles.append(env.cycle)
                bounds.pop(0)
            if sent >= total:
                break
        self.last_estimate = env.cycle

    async def wait_ready(self, limit):
        env = self.env
        for _ in range(limit):
            await RisingEdge(env.dut.clk)
            if int(env.dut.irq.value):
                self.ready_cycle = env.cycle
                return
        raise AssertionError(f"slot {self.slot} not ready after {limit} cycles")

    async def load(self, dl_symbols=1, ul_symbols=1, limit=400000):
        env = self.env
        for descriptor in self.descriptors(dl_symbols, ul_symbols):
            await env.push_descriptor(descriptor)
        self.sent_before = env.chan_source.sent
        counts = [len(self.send_group(plan)) for plan in self.plans]
        watcher = cocotb.start_soon(self.watch_chan(counts))
        await self.wait_ready(limit)
        await watcher

    async def send_symbols(self, dl_symbol, ul_symbol, limit=200000):
        """One downlink and one uplink symbol, until both have left the array.
        Returns the index of the first m_ant and of the first m_layer beat."""
        env = self.env
        dl_start = min(len(beats) for beats in env.ant_sink.beats)
        ul_start = len(env.layer_sink.beats)
        env.layer_source.send(layer_beats(self.slot, dl_symbol))
        env.ant_source.send(ant_beats(self.slot, ul_symbol, env.ports))
        length = len(dl_symbol.inputs)
        for _ in range(limit):
            await RisingEdge(env.dut.clk)
            if min(len(beats) for beats in env.ant_sink.beats) >= dl_start + length and \
                    len(env.layer_sink.beats) >= ul_start + length:
                break
        else:
            raise AssertionError("symbols did not leave the array")
        await env.core_cycles(20)
        return dl_start, ul_start


# ----------------------------------------------------------------------------
# Downlink
# ----------------------------------------------------------------------------

@dataclass
class Symbol:
    inputs: list = field(default_factory=list)
    expected: list = field(default_factory=list)
    layers: list = field(default_factory=list)


def downlink_symbol(rng, plans, num_groups, num_ant, amplitude=4096.0):
    """Layer beats and expected antenna samples (complex ints) per subcarrier."""
    by_group = {plan.group: plan for plan in plans}
    symbol = Symbol()
    for group in range(num_groups):
        lanes = ref.qpsk(rng, (16, GROUP_SC), amplitude)
        lanes_re = np.round(lanes.real).astype(np.int64)
        lanes_im = np.round(lanes.imag).astype(np.int64)
        plan = by_group.get(group)
        if plan is None or not plan.computed:
            out_re = np.zeros((num_ant, GROUP_SC), dtype=np.int64)
            out_im = np.zeros((num_ant, GROUP_SC), dtype=np.int64)
        else:
            result = plan.weights.result
            lanes_used = plan.weights.lanes
            out_re, out_im = num.apply_downlink(result.dl_re, result.dl_im, result.dl_exp,
                                                lanes_re[lanes_used], lanes_im[lanes_used])
        for sc in range(GROUP_SC):
            symbol.inputs.append([complex(lanes_re[i, sc], lanes_im[i, sc]) for i in range(16)])
            symbol.expected.append(out_re[:, sc] + 1j * out_im[:, sc])
            symbol.layers.append(lanes_re[:, sc] + 1j * lanes_im[:, sc])
    return symbol


def layer_beats(slot, symbol):
    count = len(symbol.inputs)
    return [Beat(pack_iq(lanes), symbol_tuser(slot, index == 0), index == count - 1)
            for index, lanes in enumerate(symbol.inputs)]


# ----------------------------------------------------------------------------
# Uplink
# ----------------------------------------------------------------------------

def uplink_symbol(rng, plans, num_groups, num_ant, noise_scale=1.0, target_rms=8192.0):
    """Antenna samples s = c (H^T x + n) and the expected layer lanes per subcarrier."""
    by_group = {plan.group: plan for plan in plans}
    symbol = Symbol()
    for group in range(num_groups):
        plan = by_group.get(group)
        if plan is not None and not plan.computed:
            plan = None
        if plan is None:
            samples = ref.complex_noise(rng, (num_ant, GROUP_SC), target_rms ** 2)
            layers = np.zeros((0, GROUP_SC), dtype=complex)
        else:
            layers = ref.qpsk(rng, (len(plan.users), GROUP_SC))
            noise = ref.complex_noise(rng, (num_ant, GROUP_SC), noise_scale * plan.noise_var)
            received = ref.uplink_receive(plan.channel, layers, noise)
            rms = np.sqrt(np.mean(np.abs(received) ** 2))
            samples = received * (target_rms / rms if rms else 0.0)
        s_re = np.clip(np.round(samples.real), -32768, 32767).astype(np.int64)
        s_im = np.clip(np.round(samples.imag), -32768, 32767).astype(np.int64)
        out_re = np.zeros((16, GROUP_SC), dtype=np.int64)
        out_im = np.zeros((16, GROUP_SC), dtype=np.int64)
        if plan is not None:
            result = plan.weights.result
            z_re, z_im = num.apply_uplink(result.ul_re, result.ul_im, result.ul_exp, s_re, s_im)
            for k, lane in enumerate(plan.weights.lanes):
                out_re[lane] = z_re[k]
                out_im[lane] = z_im[k]
        for sc in range(GROUP_SC):
            symbol.inputs.append(s_re[:, sc] + 1j * s_im[:, sc])
            symbol.expected.append(out_re[:, sc] + 1j * out_im[:, sc])
            symbol.layers.append(layers[:, sc] if len(layers) else np.zeros(0))
    return symbol


def uplink_tuser(slot, index, length, sinr_codes):
    """Model tuser of m_layer beat ``index`` of a symbol of ``length`` beats. The
    last beat carries the SINR code of every lane."""
    user = slot | (index == 0) << 8
    if index == length - 1:
        for lane, code in enumerate(sinr_codes):
            user |= code << (16 + 8 * lane)
    return user


def ant_beats(slot, symbol, ports):
    count = len(symbol.inputs)
    per_port = [[] for _ in range(ports)]
    for index, samples in enumerate(symbol.inputs):
        user = symbol_tuser(slot, index == 0)
        for port in range(ports):
            lanes = [complex(int(v.real), int(v.imag)) for v in samples[8 * port:8 * port + 8]]
            per_port[port].append(Beat(pack_iq(lanes), user, index == count - 1))
    return per_port


# ----------------------------------------------------------------------------
# Float64 figures
# ----------------------------------------------------------------------------

def reference_downlink(plan, dl_power_limit):
    weights = ref.normalize_layers(ref.rzf_weights(plan.channel, plan.alpha),
                                   active=[np.any(row) for row in plan.channel])
    limit = dl_power_limit / 2.0 ** 14
    if ref.antenna_power(weights).max() > limit:
        weights = ref.scale_to_power_limit(weights, limit)
    return weights


def downlink_evm(plans, symbol, received, dl_power_limit):
    """EVM of the antenna outputs against W x in float64, over the planned groups."""
    error = power = 0.0
    for plan in plans:
        if not plan.computed:
            continue
        weights = reference_downlink(plan, dl_power_limit)
        for sc in range(GROUP_SC):
            index = plan.group * GROUP_SC + sc
            layers = np.array(symbol.layers[index])[plan.weights.lanes]
            want = weights @ layers
            error += np.sum(np.abs(received[index] - want) ** 2)
            power += np.sum(np.abs(want) ** 2)
    return 10 * np.log10(error / power)


def uplink_sinr(plans):
    """Per group and layer, post-combining SINR of the block weights and of float64."""
    rows = []
    for plan in plans:
        if not plan.computed:
            continue
        live = [k for k in range(len(plan.users)) if np.any(plan.channel[k])]
        channel = plan.channel[live]
        block = plan.weights.result.ul_float()[live]
        exact = ref.mmse_weights(channel, plan.sigma2)
        got = ref.post_combining_sinr_db(block, channel, plan.noise_var)
        want = ref.post_combining_sinr_db(exact, channel, plan.noise_var)
        rows.append((plan.group, got, want))
    return rows


def output_sinr(plans, symbol, received):
    """Per layer, SINR of the uplink outputs and of float64 combining on the same samples.

    The gain is fitted per group, because every group has its own receive scale.
    """
    got, want = {}, {}
    for plan in plans:
        if not plan.computed:
            continue
        exact = ref.mmse_weights(plan.channel, plan.sigma2)
        rows = range(plan.group * GROUP_SC, (plan.group + 1) * GROUP_SC)
        samples = np.array([symbol.inputs[index] for index in rows]).T
        for k, lane in enumerate(plan.weights.lanes):
            if not np.any(plan.channel[k]):
                continue
            sent = np.array([symbol.layers[index][k] for index in rows])
            outputs = np.array([received[index][lane] for index in rows])
            accumulate(got, k, sent, outputs)
            accumulate(want, k, sent, np.conj(exact[k]) @ samples)
    return [(k, ratio_db(got[k]), ratio_db(want[k])) for k in sorted(got)]


def accumulate(table, k, sent, outputs):
    gain = np.vdot(sent, outputs) / np.vdot(sent, sent)
    signal = np.abs(gain) ** 2 * np.sum(np.abs(sent) ** 2)
    error = np.sum(np.abs(outputs - gain * sent) ** 2)
    total = table.setdefault(k, [0.0, 0.0])
    total[0] += signal
    total[1] += error


def ratio_db(total):
    return 10 * np.log10(total[0] / total[1])
