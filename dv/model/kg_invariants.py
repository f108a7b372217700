"""Closed-form NCO invariants of the engine model's dumps and snapshots."""

from kg_types import code_length

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1


class ChannelPhase:
    """Phase of one run of a channel as a single carrier count and a single code count."""

    def __init__(self, tick, nco, length, sec_len):
        self.length = length
        self.sec_len = sec_len
        self.epoch = length << 32
        self.tick = tick
        self.carr = (((nco["carr_cycles"] & MASK32) << 32) | nco["carr_phase"]) & MASK64
        self.carr_rate = nco["carr_rate"]
        self.code_rate = nco["code_rate"]
        # A chip index at or above L - 1 ends the epoch at its next carry, and a secondary index
        # at or above the length returns to 0 at the next epoch end, so until then both count as
        # the last chip or index and read as loaded
        chip = nco["code_chip"]
        sec = nco["code_sec"] if sec_len else 0
        self.loaded_chip = chip if chip >= length else None
        self.loaded_sec = sec if sec_len and sec >= sec_len else None
        chip = min(chip, length - 1)
        sec = min(sec, max(sec_len - 1, 0))
        periods = nco["code_period"] * max(sec_len, 1) + sec
        self.code = ((periods * length + chip) << 32) | nco["code_frac"]
        self.first_end = (periods * length + length) << 32
        self.slew_crossings = 0

    def advance(self, tick):
        steps = tick - self.tick
        self.carr = (self.carr + steps * self.carr_rate) & MASK64
        self.code += steps * self.code_rate
        self.tick = tick

    def slew(self, cmd):
        before = self.code // self.epoch
        self.carr = (self.carr + cmd["carr_slew"]) & MASK64
        self.code += cmd["code_slew"]
        if self.sec_len:
            epochs = self.code // self.epoch
            rest = self.code - epochs * self.epoch
            period, sec = divmod(epochs, self.sec_len)
            sec = (sec + cmd["sec_slew"]) % self.sec_len
            self.code = (period * self.sec_len + sec) * self.epoch + rest
        self.slew_crossings += self.code // self.epoch - before

    def state(self):
        epochs = self.code // self.epoch
        rest = self.code - epochs * self.epoch
        if self.sec_len:
            period, sec = divmod(epochs, self.sec_len)
        else:
            period, sec = epochs, 0
        cycles = self.carr >> 32
        if self.code < self.first_end:
            if self.loaded_chip is not None:
                rest = (self.loaded_chip << 32) | (rest & MASK32)
            if self.loaded_sec is not None:
                sec = self.loaded_sec
        return {
            "carr_cycles": cycles - (1 << 32) if cycles >> 31 else cycles,
            "carr_phase": self.carr & MASK32,
            "carr_rate": self.carr_rate,
            "code_period": period & 0xFFFF,
            "code_sec": sec,
            "code_chip": rest >> 32,
            "code_frac": rest & MASK32,
            "code_rate": self.code_rate,
        }


def check(model, cfgs, end_tick):
    """Returns the violations found in the dumps, snapshots and probes of model. Any object with
    the model's attributes will do, so the testbench's observations can be checked too."""
    problems = []
    runs = {}
    for tick, chan, kind, cmd in model.applied:
        runs.setdefault(chan, []).append((tick, kind, cmd))
    resets = sorted(t for t, what in model.log if what == "reset")

    for chan, events in runs.items():
        dumps = [d for d in model.dumps if d["chan"] == chan]
        snaps = [(s[chan]["tick"], s[chan]) for s in model.snapshots if s[chan]["active"]]
        snaps += [(p["tick"], p) for p in model.probes if p["chan"] == chan and p["active"]]

        # Split into runs: a load or start begins one, a stop, reset or a new load ends it
        starts = [i for i, e in enumerate(events) if e[1] == "load"]
        for number, first in enumerate(starts):
            last = starts[number + 1] if number + 1 < len(starts) else len(events)
            run_events = events[first:last]
            begin = run_events[0][0]
            finish = end_tick
            for tick, kind, _ in run_events[1:]:
                if kind == "stop":
                    finish = tick
                    break
            if number + 1 < len(starts):
                finish = min(finish, events[starts[number + 1]][0])
            ended_by_reset = False
            for reset in resets:
                if begin < reset <= finish:
                    finish = reset
                    ended_by_reset = True
            # Code fields are those the start or load installed
            code = run_events[0][2]["code"]
            length = code_length(code["band"])
            sec_len = code["sec_len_pilot"]
            phase = ChannelPhase(begin, run_events[0][2]["nco"], length, sec_len)
            timeline = [(t, k, c) for t, k, c in run_events[1:] if k in ("rate", "slew") and t < finish]
            run_dumps = [d for d in dumps if begin < d["abs_tick"] <= finish]
            run_snaps = [(model_tick(model, s[0], begin), s[1]) for s in snaps]
            run_snaps = [(t, s) for t, s in run_snaps if begin <= t < finish]
            points = sorted([(t, 0, "event", (k, c)) for t, k, c in timeline]
                            + [(d["abs_tick"], -1, "dump", d) for d in run_dumps]
                            + [(t, 1, "snap", s) for t, s in run_snaps],
                            key=lambda p: (p[0], p[1]))
            epochs_seen = phase.code // phase.epoch
            crossings_at_last = phase.slew_crossings
            for tick, _, what, item in points:
                phase.advance(tick)
                if what == "event":
                    kind, cmd = item
                    if kind == "slew":
                        phase.slew(cmd)
                    else:
                        phase.carr_rate = cmd["carr_rate"]
                        phase.code_rate = cmd["code_rate"]
                elif what == "dump":
                    state = phase.state()
                    if state["code_chip"] != 0 or state["code_frac"] >= phase.code_rate:
                        problems.append("chan %d dump at tick %d is not at an epoch start "
                                        "(chip %d frac %d)" % (chan, tick, state["code_chip"],
                                                               state["code_frac"]))
                    epochs = phase.code // phase.epoch
                    advanced = epochs - epochs_seen - (phase.slew_crossings - crossings_at_last)
                    if advanced != 1:
                        problems.append("chan %d dump at tick %d follows %d epoch ends since the "
                                        "previous dump" % (chan, tick, advanced))
                    epochs_seen = epochs
                    crossings_at_last = phase.slew_crossings
                    if item["carr_rate"] != phase.carr_rate or item["code_rate"] != phase.code_rate:
                        problems.append("chan %d dump at tick %d carries rates other than those "
                                        "applied" % (chan, tick))
                else:
                    expected = phase.state()
                    for field, value in expected.items():
                        if item["nco"][field] != value:
                            problems.append("chan %d state at tick %d: %s is %d, sum of applied "
                                            "commands gives %d" % (chan, tick, field,
                                                                   item["nco"][field], value))
            # No epoch end without its dump up to the end of the run. A reset may take the
            # dumps still in the collector with it.
            if finish < end_tick - 8 and not ended_by_reset:
                phase.advance(finish)
                epochs = phase.code // phase.epoch
                missing = epochs - epochs_seen - (phase.slew_crossings - crossings_at_last)
                if missing != 0:
                    problems.append("chan %d run from tick %d: %d epoch ends without a dump"
                                    % (chan, begin, missing))
    return problems


def model_tick(model, stamp, near):
    return near + (((stamp - model.stamp(near)) + (1 << 31)) & MASK32) - (1 << 31)
