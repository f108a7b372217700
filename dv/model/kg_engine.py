"""Correlator engine array model: NCOs, replicas, accumulation, dumps, commands and probes."""

import numpy as np

from kg_types import (BAND_E1, CMD_LOAD, CMD_RATE, CMD_SLEW, CMD_START, CMD_STOP, DUMP_MAX,
                      TAP_DP, TAP_E, TAP_L, TAP_N, TAP_P, TAP_VE, TAP_VL, TICK_MASK, code_length,
                      COS_TABLE, SIN_TABLE)
from kg_codes import noise_cycle

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
COS = np.array(COS_TABLE, dtype=np.int64)
SIN = np.array(SIN_TABLE, dtype=np.int64)
NUM_ACC = 16  # seven taps and the half prompt, I and Q
BLANK_MAX = (1 << 17) - 1


def clamp_offset(offset):
    """Tap offsets beyond one chip either way act as one chip."""
    return max(-16, min(16, offset))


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
        if cmd["chan"] >= self.num_chan or op > CMD_STOP:
            self.stale_count += 1
            return None
        slot = self.slots[cmd["chan"]]
        kind = {CMD_RATE: "rate", CMD_SLEW: "slew", CMD_LOAD: "load", CMD_START: "load",
                CMD_STOP: "stop"}[op]
        # Stale commands are dropped as they land, so they never replace a pending one. A load
        # needs its generation alone, so it can start an idle slot, but never replaces a pending
        # host start, which retires that generation.
        pending_load = slot.pending.get("load")
        if op in (CMD_RATE, CMD_SLEW) and (not slot.active or cmd["gen"] != slot.gen):
            self.stale_count += 1
            return None
        if op == CMD_LOAD and (cmd["gen"] != slot.gen
                               or (pending_load is not None and pending_load[0]["op"] == CMD_START)):
            self.stale_count += 1
            return None
        stamp = self.stamp(tick)
        if tick_reached(stamp, cmd["apply_tick"]) and stamp != cmd["apply_tick"]:
            self.late_count += 1
            apply_at = tick
        else:
            apply_at = tick + ((cmd["apply_tick"] - stamp) & TICK_MASK)
        slot.pending[kind] = (cmd, apply_at)
        return apply_at

    def apply_due(self, tick):
        for slot in self.slots:
            due = {kind: entry[0] for kind, entry in slot.pending.items() if entry[1] == tick}
            if not due:
                continue
            for kind in due:
                del slot.pending[kind]
            if "stop" in due:
                slot.pending.clear()
                if slot.active:
                    slot.active = False
                    slot.gen = (slot.gen + 1) & 0xFF
                    self.applied.append((tick, slot.chan, "stop", due["stop"]))
                continue
            if "load" in due:
                cmd = due["load"]
                if cmd["op"] == CMD_START or cmd["gen"] == slot.gen:
                    self._load(slot, cmd["nco"])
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

    def _load(self, slot, nco):
        cfg = self.cfg[slot.chan]
        length = code_length(cfg["band"])
        slot.active = True
        slot.loaded = True
        slot.gen = (slot.gen + 1) & 0xFF
        slot.first = True
        slot.carr = ((nco["carr_cycles"] & MASK32) << 32) | (nco["carr_phase"] & MASK32)
        slot.carr_rate = nco["carr_rate"]
        chip = nco["code_chip"] % length
        slot.code_pos = (chip << 32) | nco["code_frac"]
        slot.code_rate = nco["code_rate"]
        slot.sec = nco["code_sec"]
        slot.period = nco["code_period"]
        slot.noise_count = 0
        slot.clear_acc()

    def _slew(self, slot, cmd):
        cfg = self.cfg[slot.chan]
        length = code_length(cfg["band"])
        sec_len = cfg["sec_len_pilot"]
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
        sec_len = self.cfg[slot.chan]["sec_len_pilot"]
        if sec_len == 0:
            slot.period = (slot.period + direction) & 0xFFFF
            return
        if direction > 0:
            slot.sec += 1
            if slot.sec == sec_len:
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
            "band": self.cfg[chan]["band"] if self.cfg[chan] else 0,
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

    def _process_slot(self, slot, start, count, samples):
        cfg = self.cfg[slot.chan]
        band = cfg["band"]
        length = code_length(band)
        pilot_bits, data_bits = self.memory.chan_codes(cfg)
        pilot_sign = 1 - 2 * pilot_bits.astype(np.int64)
        data_sign = 1 - 2 * data_bits.astype(np.int64)

        steps = np.arange(count, dtype=np.int64)
        position = slot.code_pos + steps * slot.code_rate
        chip_abs = position >> 32
        epoch = chip_abs // length
        prompt_chip = chip_abs - epoch * length
        next_epoch = ((position + slot.code_rate) >> 32) // length
        phase_low = ((slot.carr & MASK32) + steps * slot.carr_rate) & MASK32
        index = phase_low >> 27

        # Replica of each tap
        def replica(offset, sign_table):
            tap = position + (offset << 28)
            chip = (tap >> 32) % length
            value = sign_table[chip]
            if band == BAND_E1:
                value = value * np.where((tap & MASK32) < (1 << 31), 1, -1)
            return value

        offsets = {TAP_VE: clamp_offset(cfg["off_ve"]), TAP_E: clamp_offset(cfg["off_e"]), TAP_P: 0,
                   TAP_L: clamp_offset(cfg["off_l"]), TAP_VL: clamp_offset(cfg["off_vl"])}
        replicas = {tap: replica(offset, pilot_sign) for tap, offset in offsets.items()}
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
        for tap in range(7):
            products[2 * tap] = replicas[tap] * mixed_i
            products[2 * tap + 1] = replicas[tap] * mixed_q
        first_half = prompt_chip < (length // 2)
        products[14] = np.where(first_half, products[2 * TAP_P], 0)
        products[15] = np.where(first_half, products[2 * TAP_P + 1], 0)

        # Epoch segments
        segment_start = 0
        for end in np.nonzero(next_epoch != epoch)[0]:
            segment = slice(segment_start, end + 1)
            self._accumulate(slot, products[:, segment])
            slot.blank_count += int(blank[segment].sum())
            self._dump(slot, start + int(end) + 1)
            segment_start = int(end) + 1
        if segment_start < count:
            self._accumulate(slot, products[:, segment_start:])
            slot.blank_count += int(blank[segment_start:].sum())

        end_position = slot.code_pos + count * slot.code_rate
        slot.code_pos = end_position - ((end_position >> 32) // length) * (length << 32)
        slot.carr = (slot.carr + count * slot.carr_rate) & MASK64
        slot.noise_count += count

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
        cfg = self.cfg[slot.chan]
        sec_len = cfg["sec_len_pilot"]
        sec_chip = self.memory.sec_bit(cfg["code_slot"], False, slot.sec) if sec_len else 0
        taps = [{"i": int(slot.acc[2 * t]), "q": int(slot.acc[2 * t + 1])} for t in range(7)]
        self.dumps.append({
            "chan": slot.chan,
            "gen": slot.gen,
            "first": int(slot.first),
            "band": cfg["band"],
            "tick": self.stamp(tick),
            "abs_tick": tick,
            "sec_chip": sec_chip,
            "sec_index": slot.sec,
            "blank_count": min(slot.blank_count, BLANK_MAX),
            "sat": int(slot.sat),
            "carr_rate": slot.carr_rate,
            "code_rate": slot.code_rate,
            "taps": taps,
            "half_prompt": {"i": int(slot.acc[14]), "q": int(slot.acc[15])},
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
