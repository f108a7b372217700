"""Correlator engine array model: NCOs, replicas, accumulation, dumps, commands and probes."""

import numpy as np

from kg_types import (BAND_E1, CMD_LOAD, CMD_RATE, CMD_SLEW, CMD_START, CMD_STOP, CMD_TAPSET,
                      DUMP_MAX, NUM_TAPS, OFFSET_ONE_CHIP, TAP_DP, TAP_E, TAP_L, TAP_N, TAP_NE,
                      TAP_NL, TAP_P, TAP_SET_MULTIPATH, TAP_SET_STANDARD, TAP_VE, TAP_VL, TICK_MASK,
                      code_length, corr_cfg_of, COS_TABLE, SIN_TABLE)
from kg_codes import noise_cycle

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
COS = np.array(COS_TABLE, dtype=np.int64)
SIN = np.array(SIN_TABLE, dtype=np.int64)
NUM_ACC = 2 * NUM_TAPS + 2  # nine taps and the half prompt, I and Q
HALF_I = 2 * NUM_TAPS
BLANK_MAX = (1 << 17) - 1
OFFSET_TAPS = {TAP_VE: "ve", TAP_E: "e", TAP_NE: "ne", TAP_NL: "nl", TAP_L: "l", TAP_VL: "vl"}


def clamp_offset(offset):
    """Tap offsets beyond one chip either way act as one chip."""
    return max(-OFFSET_ONE_CHIP, min(OFFSET_ONE_CHIP, offset))


def tap_shift(offset):
    """Position of a tap from the prompt in 2^-32 chip. A negative offset is early, so its
    replica sits ahead of the prompt."""
    return -clamp_offset(offset) << 26


def tick_reached(a_stamp, b_stamp):
    return ((a_stamp - b_stamp) & TICK_MASK) < (1 << 31)


def to_signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


class Slot:
    def __init__(self, chan):
        self.chan = chan
        self.reset()

    def reset(self):
        self.active = False
        self.loaded = False    # state defined: loaded since the last reset
        self.gen = 0
        self.first = False
        self.carr = 0          # 64-bit carrier phase, cycles above fraction
        self.carr_rate = 0
        self.code_pos = 0      # chip * 2^32 + fraction
        self.code_rate = 0
        self.sec = 0
        self.period = 0
        self.noise_count = 0
        self.pending = {}      # kind -> (cmd, apply tick absolute)
        self.code = None       # code fields latched at the last start or load
        self.tap_set = TAP_SET_STANDARD
        self.offsets = None    # tap offsets latched at the last start, load or set change
        self.tap_pending = None  # (cmd, absolute tick from which an epoch boundary applies it)
        self.boundary_at = None  # epoch boundary at the end of the last processed block
        self.clear_acc()

    def clear_acc(self):
        self.acc = np.zeros(NUM_ACC, dtype=np.int64)
        self.sat = False
        self.blank_count = 0

    def nco_state(self):
        return {
            "carr_cycles": to_signed32(self.carr >> 32),
            "carr_phase": self.carr & MASK32,
            "carr_rate": self.carr_rate,
            "code_period": self.period & 0xFFFF,
            "code_sec": self.sec,
            "code_chip": self.code_pos >> 32,
            "code_frac": self.code_pos & MASK32,
            "code_rate": self.code_rate,
        }


class EngineModel:
    """Engine array of num_chan slots fed by one sample stream per band."""

    def __init__(self, num_chan, memory, tick_base=0):
        self.num_chan = num_chan
        self.memory = memory
        self.tick_base = tick_base
        self.slots = [Slot(c) for c in range(num_chan)]
        self.cfg = [None] * num_chan
        self.noise = [noise_cycle(c) for c in range(num_chan)]
        self.dumps = []
        self.snapshots = []
        self.probes = []
        self.log = []
        self.late_count = 0
        self.stale_count = 0
        self.applied = []   # (tick, chan, kind, cmd) of every applied command, for invariant checks

    # Ticks are sample numbers from the start of the run, stamped modulo 2^32 on the buses
    def stamp(self, tick):
        return (self.tick_base + tick) & TICK_MASK

    # Commands
    def arrive(self, tick, cmd):
        """cmd reaches its slot before sample tick is processed."""
        op = cmd["op"]
        if cmd["chan"] >= self.num_chan or op > CMD_TAPSET:
            self.stale_count += 1
            return None
        slot = self.slots[cmd["chan"]]
        kind = {CMD_RATE: "rate", CMD_SLEW: "slew", CMD_LOAD: "load", CMD_START: "load",
                CMD_STOP: "stop", CMD_TAPSET: "tapset"}[op]
        # Stale commands are dropped as they land, so they never replace a pending one. A load
        # needs its generation alone, so it can start an idle slot, but never replaces a pending
        # host start, which retires that generation.
        pending_load = slot.pending.get("load")
        if op in (CMD_RATE, CMD_SLEW, CMD_TAPSET) and (not slot.active or cmd["gen"] != slot.gen):
            self.stale_count += 1
            return None
        if op == CMD_LOAD and (cmd["gen"] != slot.gen
                               or (pending_load is not None and pending_load[0]["op"] == CMD_START)):
            self.stale_count += 1
            return None
        stamp = self.stamp(tick)
        waited = cmd.get("prep_applied")
        if waited is not None:
            # A load that waited for its preparation applies at the sample the array gave, and
            # is late exactly when that is not its apply tick
            apply_at = waited
            if self.stamp(waited) != cmd["apply_tick"]:
                self.late_count += 1
        elif tick_reached(stamp, cmd["apply_tick"]) and stamp != cmd["apply_tick"]:
            self.late_count += 1
            apply_at = tick
        else:
            apply_at = tick + ((cmd["apply_tick"] - stamp) & TICK_MASK)
        # A set change waits in its own register for an epoch boundary, never in the
        # pending registers of the NCO commands
        if kind == "tapset":
            slot.tap_pending = (cmd, apply_at)
            return None
        slot.pending[kind] = (cmd, apply_at)
        return apply_at

    def apply_due(self, tick):
        for slot in self.slots:
            if slot.boundary_at == tick and slot.tap_pending and tick >= slot.tap_pending[1]:
                self._switch_set(slot, tick)
            slot.boundary_at = None
            due = {kind: entry[0] for kind, entry in slot.pending.items() if entry[1] == tick}
            if not due:
                continue
            for kind in due:
                del slot.pending[kind]
            if "stop" in due:
                slot.pending.clear()
                slot.tap_pending = None
                slot.tap_set = TAP_SET_STANDARD
                if slot.active:
                    slot.active = False
                    slot.gen = (slot.gen + 1) & 0xFF
                    self.applied.append((tick, slot.chan, "stop", due["stop"]))
                continue
            if "load" in due:
                cmd = due["load"]
                if cmd["op"] == CMD_START or cmd["gen"] == slot.gen:
                    self._load(slot, cmd)
                    self.applied.append((tick, slot.chan, "load", cmd))
                    continue
                self.stale_count += 1
            for kind in ("slew", "rate"):
                if kind not in due:
                    continue
                cmd = due[kind]
                if not slot.active or cmd["gen"] != slot.gen:
                    self.stale_count += 1
                    continue
                if kind == "slew":
                    self._slew(slot, cmd)
                else:
                    slot.carr_rate = cmd["carr_rate"]
                    slot.code_rate = cmd["code_rate"]
                self.applied.append((tick, slot.chan, kind, cmd))

    def _load(self, slot, cmd):
        nco = cmd["nco"]
        slot.code = dict(cmd["code"])
        slot.tap_set = TAP_SET_STANDARD
        slot.tap_pending = None
        slot.offsets = self._offsets_of(slot.chan, TAP_SET_STANDARD)
        slot.active = True
        slot.loaded = True
        slot.gen = (slot.gen + 1) & 0xFF
        slot.first = True
        slot.carr = ((nco["carr_cycles"] & MASK32) << 32) | (nco["carr_phase"] & MASK32)
        slot.carr_rate = nco["carr_rate"]
        # A chip index at or above L - 1 is kept as loaded, reads chip K mod L and ends the
        # epoch at its next carry
        slot.code_pos = (nco["code_chip"] << 32) | nco["code_frac"]
        slot.code_rate = nco["code_rate"]
        slot.sec = nco["code_sec"]
        slot.period = nco["code_period"]
        slot.noise_count = 0
        slot.clear_acc()

    def _offsets_of(self, chan, tap_set):
        taps = corr_cfg_of(self.cfg[chan])
        return dict(taps["taps_mp"] if tap_set == TAP_SET_MULTIPATH else taps["taps_std"])

    def _slew(self, slot, cmd):
        length = code_length(slot.code["band"])
        sec_len = slot.code["sec_len_pilot"]
        slot.carr = (slot.carr + cmd["carr_slew"]) & MASK64
        position = slot.code_pos + cmd["code_slew"]
        if position < 0:
            position += length << 32
            self._sec_step(slot, -1)
        elif position >= (length << 32):
            position -= length << 32
            self._sec_step(slot, 1)
        slot.code_pos = position
        if sec_len:
            slot.sec = (slot.sec + cmd["sec_slew"]) % sec_len

    def _sec_step(self, slot, direction):
        sec_len = slot.code["sec_len_pilot"]
        if sec_len == 0:
            slot.period = (slot.period + direction) & 0xFFFF
            return
        if direction > 0:
            slot.sec += 1
            if slot.sec >= sec_len:
                slot.sec = 0
                slot.period = (slot.period + 1) & 0xFFFF
        else:
            if slot.sec == 0:
                slot.sec = sec_len - 1
                slot.period = (slot.period - 1) & 0xFFFF
            else:
                slot.sec -= 1

    # Observation
    def probe_record(self, tick, chan):
        slot = self.slots[chan]
        return {
            "chan": chan,
            "gen": slot.gen,
            "active": int(slot.active),
            "band": slot.code["band"] if slot.code else 0,
            "tap_set": slot.tap_set,
            "tick": self.stamp(tick),
            "nco": slot.nco_state(),
            "kept": int(slot.loaded),
        }

    # Datapath
    def process(self, start, stop, samples):
        """Correlate samples start..stop-1 on every active slot and advance."""
        count = stop - start
        if count <= 0:
            return
        for slot in self.slots:
            if slot.active:
                self._process_slot(slot, start, count, samples)

    def _process_slot(self, slot, start, count, samples, set_check=True):
        code = slot.code
        band = code["band"]
        length = code_length(band)

        # A loaded chip index at or above L stays until its next carry, which ends the epoch, so
        # the block is cut after that sample
        overflow = (slot.code_pos >> 32) >= length
        if overflow and slot.code_rate:
            carry = -(-((1 << 32) - (slot.code_pos & MASK32)) // slot.code_rate) - 1
            if carry + 1 < count:
                head = carry + 1
                self._process_slot(slot, start, head, samples, set_check)
                if slot.boundary_at == start + head:
                    slot.boundary_at = None
                    self._switch_set(slot, start + head)
                self._process_slot(slot, start + head, count - head, samples, set_check)
                return
        pilot_bits, data_bits = self.memory.chan_codes(code)
        pilot_sign = 1 - 2 * pilot_bits.astype(np.int64)
        data_sign = 1 - 2 * data_bits.astype(np.int64)

        steps = np.arange(count, dtype=np.int64)
        position = slot.code_pos + steps * slot.code_rate
        chip_abs = position >> 32
        if overflow:
            epoch = np.zeros(count, dtype=np.int64)
            next_epoch = ((position + slot.code_rate) >> 32) - chip_abs
        else:
            epoch = chip_abs // length
            next_epoch = ((position + slot.code_rate) >> 32) // length
        ends = np.nonzero(next_epoch != epoch)[0]

        # A pending set change takes the first epoch boundary at or after its tick, so the
        # block is cut there and the rest is taken with the new offsets
        if set_check and slot.tap_pending is not None:
            apply_at = slot.tap_pending[1]
            for end in ends:
                boundary = start + int(end) + 1
                if boundary >= apply_at:
                    head = int(end) + 1
                    self._process_slot(slot, start, head, samples, set_check=False)
                    # At the end of the block the switch waits for that tick's configuration
                    # writes and is made by apply_due
                    if head == count:
                        slot.boundary_at = boundary
                        return
                    self._switch_set(slot, boundary)
                    self._process_slot(slot, start + head, count - head, samples)
                    return

        # The half prompt compares the state's chip index, so a chip beyond the code is in the
        # second half
        prompt_chip = chip_abs - epoch * length
        phase_low = ((slot.carr & MASK32) + steps * slot.carr_rate) & MASK32
        index = phase_low >> 27

        # Replica of each tap
        def replica(shift, sign_table):
            tap = position + shift
            chip = (tap >> 32) % length
            value = sign_table[chip]
            if band == BAND_E1:
                value = value * np.where((tap & MASK32) < (1 << 31), 1, -1)
            return value

        replicas = {tap: replica(tap_shift(slot.offsets[name]), pilot_sign)
                    for tap, name in OFFSET_TAPS.items()}
        replicas[TAP_P] = replica(0, pilot_sign)
        replicas[TAP_DP] = replica(0, data_sign)
        noise = self.noise[slot.chan]
        noise_index = (slot.noise_count + steps) % len(noise)
        replicas[TAP_N] = replicas[TAP_P] * (1 - 2 * noise[noise_index].astype(np.int64))

        # Carrier wipe-off
        key = "e1" if band == BAND_E1 else "e5a"
        blank = samples[key + "_blank"][start:start + count].astype(np.int64)
        sample_i = samples[key + "_i"][start:start + count].astype(np.int64) * (1 - blank)
        sample_q = samples[key + "_q"][start:start + count].astype(np.int64) * (1 - blank)
        cos = COS[index]
        sin = SIN[index]
        mixed_i = sample_i * cos + sample_q * sin
        mixed_q = sample_q * cos - sample_i * sin

        products = np.empty((NUM_ACC, count), dtype=np.int64)
        for tap in range(NUM_TAPS):
            products[2 * tap] = replicas[tap] * mixed_i
            products[2 * tap + 1] = replicas[tap] * mixed_q
        first_half = prompt_chip < (length // 2)
        products[HALF_I] = np.where(first_half, products[2 * TAP_P], 0)
        products[HALF_I + 1] = np.where(first_half, products[2 * TAP_P + 1], 0)

        # Epoch segments
        segment_start = 0
        for end in ends:
            segment = slice(segment_start, end + 1)
            self._accumulate(slot, products[:, segment])
            slot.blank_count += int(blank[segment].sum())
            self._dump(slot, start + int(end) + 1)
            segment_start = int(end) + 1
        if segment_start < count:
            self._accumulate(slot, products[:, segment_start:])
            slot.blank_count += int(blank[segment_start:].sum())

        end_position = slot.code_pos + count * slot.code_rate
        if overflow:
            if (end_position >> 32) > (slot.code_pos >> 32):
                end_position -= ((slot.code_pos >> 32) + 1) << 32
            slot.code_pos = end_position
        else:
            slot.code_pos = end_position - ((end_position >> 32) // length) * (length << 32)
        slot.carr = (slot.carr + count * slot.carr_rate) & MASK64
        slot.noise_count += count

    def _switch_set(self, slot, tick):
        cmd = slot.tap_pending[0]
        slot.tap_pending = None
        slot.tap_set = cmd["tap_set"]
        slot.offsets = self._offsets_of(slot.chan, slot.tap_set)
        self.applied.append((tick, slot.chan, "tapset", cmd))

    def _accumulate(self, slot, block):
        if block.shape[1] == 0:
            return
        running = slot.acc[:, None] + np.cumsum(block, axis=1)
        if np.all(np.abs(running) <= DUMP_MAX):
            slot.acc = running[:, -1].copy()
            return
        for row in range(NUM_ACC):
            total = int(slot.acc[row])
            for value in block[row]:
                total += int(value)
                if total > DUMP_MAX:
                    total = DUMP_MAX
                    slot.sat = True
                elif total < -DUMP_MAX:
                    total = -DUMP_MAX
                    slot.sat = True
            slot.acc[row] = total

    def _dump(self, slot, tick):
        code = slot.code
        sec_len = code["sec_len_pilot"]
        sec_chip = self.memory.sec_bit(code["code_slot"], False, slot.sec) if sec_len else 0
        taps = [{"i": int(slot.acc[2 * t]), "q": int(slot.acc[2 * t + 1])}
                for t in range(NUM_TAPS)]
        self.dumps.append({
            "chan": slot.chan,
            "gen": slot.gen,
            "first": int(slot.first),
            "band": code["band"],
            "tick": self.stamp(tick),
            "abs_tick": tick,
            "sec_chip": sec_chip,
            "sec_index": slot.sec,
            "blank_count": min(slot.blank_count, BLANK_MAX),
            "sat": int(slot.sat),
            "tap_set": slot.tap_set,
            "carr_rate": slot.carr_rate,
            "code_rate": slot.code_rate,
            "taps": taps,
            "half_prompt": {"i": int(slot.acc[HALF_I]), "q": int(slot.acc[HALF_I + 1])},
        })
        slot.first = False
        slot.clear_acc()
        self._sec_step(slot, 1)

    # Whole run
    def run(self, samples, events, num_ticks):
        """events: list of (tick, kind, payload) with kind in cfg, arrive, snap, probe, reset.
        Arrivals are placed before the apply check of their tick."""
        order = {"reset": 0, "cfg": 1, "arrive": 2, "snap": 4, "probe": 4}
        queue = sorted(events, key=lambda e: (e[0], order[e[1]]))
        breakpoints = set(e[0] for e in queue)
        for tick, kind, payload in queue:
            if kind == "arrive":
                stamp = self.stamp(tick)
                ahead = (payload["apply_tick"] - stamp) & TICK_MASK
                if ahead < (1 << 31):
                    breakpoints.add(tick + ahead)
                if payload.get("prep_applied") is not None:
                    breakpoints.add(payload["prep_applied"])
        breakpoints = sorted(b for b in breakpoints if b < num_ticks) + [num_ticks]
        event_index = 0
        current = 0
        for point in breakpoints:
            self.process(current, point, samples)
            current = point
            if point >= num_ticks:
                break
            applied_before = False
            while event_index < len(queue) and queue[event_index][0] == point:
                tick, kind, payload = queue[event_index]
                if kind in ("snap", "probe") and not applied_before:
                    self.apply_due(point)
                    applied_before = True
                if kind == "reset":
                    for slot in self.slots:
                        slot.reset()
                    self.log.append((tick, "reset"))
                elif kind == "cfg":
                    self.cfg[payload["chan"]] = payload["cfg"]
                elif kind == "arrive":
                    self.arrive(tick, payload)
                elif kind == "snap":
                    self.snapshots.append([self.probe_record(tick, c) for c in range(self.num_chan)])
                elif kind == "probe":
                    self.probes.append(self.probe_record(tick, payload["chan"]))
                event_index += 1
            if not applied_before:
                self.apply_due(point)
