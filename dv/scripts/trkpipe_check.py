"""Compares the tracking pipeline bench's logs with dv/model/trk_model.py."""
import gc
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import trk_model as tm  # noqa: E402

PASS_FIELDS = ("chan", "gen", "first", "band", "tick", "epochs", "ti_step", "sat",
               "blank_count", "found", "complement", "rotation", "carr_rate", "code_rate")
MAX_LISTED = 12


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unsigned(value, width):
    return value & ((1 << width) - 1)


def pairs(values, width):
    values = [signed(v, width) for v in values]
    return [(values[k], values[k + 1]) for k in range(0, len(values), 2)]


# The simulator prints some signed struct fields with stray bits above their
# width, so every field is cut to its declared width when it is read.

def parse_dump(f):
    v = list(map(int, f))
    return {
        "chan": v[0], "gen": v[1], "first": v[2], "band": v[3], "tick": v[4], "sec_chip": v[5],
        "sec_index": v[6], "blank_count": v[7], "sat": v[8], "carr_rate": signed(v[9], 32),
        "code_rate": unsigned(v[10], 32), "taps": pairs(v[11:25], 24),
        "half_prompt": tuple(pairs(v[25:27], 24)[0]),
        "ctrl": {"ti_step": v[27], "synced": v[28], "restart": v[29]}, "cycle": v[30],
    }


def parse_coh(f):
    v = list(map(int, f))
    t = pass_fields(v)
    t["taps"] = pairs(v[14:26], 32)
    t["half_first"] = pairs(v[26:28], 24)[0]
    t["half_second"] = pairs(v[28:30], 24)[0]
    t["cycle"] = v[30]
    return t


DISC_RESULTS = ("phase_err", "freq_err", "code_err", "mag_ve", "mag_e", "mag_p", "mag_l",
                "mag_vl", "power_p", "power_n", "cycle")


def pass_fields(v):
    t = dict(zip(PASS_FIELDS, v[:14]))
    t["carr_rate"] = signed(t["carr_rate"], 32)
    t["code_rate"] = unsigned(t["code_rate"], 32)
    return t


def parse_disc(f):
    v = list(map(int, f))
    t = pass_fields(v)
    t.update(zip(DISC_RESULTS, v[14:25]))
    for field in ("phase_err", "freq_err", "code_err"):
        t[field] = signed(t[field], 16)
    for field in ("mag_ve", "mag_e", "mag_p", "mag_l", "mag_vl"):
        t[field] = unsigned(t[field], 32)
    for field in ("power_p", "power_n"):
        t[field] = unsigned(t[field], 64)
    return t


# Parsed logs by path, for the checks that compare the replayed run with the
# live one after their own pass. The checks and the model only read the
# records, so one copy serves both passes. The verdict check reads each log
# once and uses read_log, because every kept log makes the collector's passes
# during the check slower.
LOGS = {}


def read_log_kept(path):
    if path not in LOGS:
        LOGS[path] = read_log(path)
    return LOGS[path]


# The collector stays off while a log is parsed, because the records hold no
# cycles and its passes over the growing heap only slow the parse down.
def read_log(path):
    gc.disable()
    try:
        return parse_log(path)
    finally:
        gc.enable()


def parse_log(path):
    log = {"dumps": [], "coh": [], "disc": [], "lock": [], "loop_cmd": [], "lock_cmd": [],
           "cfg": {}, "end": None, "truth": [], "sec": [], "starts": [], "other": []}
    if not os.path.exists(path):
        raise SystemExit(f"trkpipe: log {path} is missing")
    with open(path) as f:
        for number, line in enumerate(f, 1):
            fields = line.split()
            if not fields:
                continue
            kind, rest = fields[0], fields[1:]
            try:
                if kind == "DUMP":
                    log["dumps"].append(parse_dump(rest))
                elif kind == "COH":
                    log["coh"].append(parse_coh(rest))
                elif kind == "DISC":
                    log["disc"].append(parse_disc(rest))
                elif kind == "LOCK":
                    t = parse_disc(rest[1:])
                    t["mode"] = int(rest[0])
                    log["lock"].append(t)
                elif kind in ("LOOPCMD", "LOCKCMD"):
                    v = list(map(int, rest))
                    v[5] = signed(v[5], 32)
                    v[6] = unsigned(v[6], 32)
                    v[7] = signed(v[7], 32)
                    v[8] = signed(v[8], 32)
                    v[9] = signed(v[9], 7)
                    names = ("op", "src", "chan", "gen", "apply_tick", "carr_rate", "code_rate",
                             "carr_slew", "code_slew", "sec_slew", "cycle")
                    log["loop_cmd" if kind == "LOOPCMD" else "lock_cmd"].append(
                        dict(zip(names, v)))
                elif kind == "CFG":
                    v = list(map(int, rest))
                    log["cfg"][v[0]] = {"band": v[1], "ti_target": v[2], "coast": v[3],
                                        "pll3": v[4], "dll2": v[5], "sync_max": v[6]}
                elif kind == "SEC":
                    log["sec"].append(list(map(int, rest[:4])) + [float(rest[4])])
                elif kind == "TRUTH":
                    log["truth"].append(rest)
                elif kind == "START":
                    log["starts"].append(list(map(int, rest)))
                elif kind == "END":
                    log["end"] = list(map(int, rest))
                elif kind in ("PARAM", "VERDICT", "REACQ", "HOREQ", "EVENT", "STOP",
                              "LOAD"):
                    log["other"].append(fields)
                else:
                    raise ValueError(f"unknown record {kind}")
            except (ValueError, IndexError) as err:
                raise SystemExit(f"trkpipe: {path}:{number}: unparsed line ({err})")
    if log["end"] is None:
        raise SystemExit(f"trkpipe: {path} has no END record, the run did not finish")
    return log


def by_channel(items):
    out = {}
    for item in items:
        out.setdefault(item["chan"], []).append(item)
    return out


class Report:
    def __init__(self, name):
        self.name = name
        self.failures = []
        self.compared = 0

    def fail(self, text):
        self.failures.append(text)

    def finish(self):
        for text in self.failures[:MAX_LISTED]:
            print(f"  MISMATCH {text}")
        if len(self.failures) > MAX_LISTED:
            print(f"  ... {len(self.failures) - MAX_LISTED} more")
        if self.compared == 0:
            print(f"{self.name}: FAIL, nothing was compared")
            return 1
        if self.failures:
            print(f"{self.name}: FAIL, {len(self.failures)} mismatches in {self.compared} "
                  "transactions")
            return 1
        print(f"{self.name}: PASS, {self.compared} transactions")
        return 0


def model_coh(log):
    model = tm.CohModel()
    expected = []
    for d in log["dumps"]:
        sync_max = log["cfg"][d["chan"]]["sync_max"]
        txn = model.dump(d, d["ctrl"], sync_max)
        if txn is not None:
            expected.append(txn)
    return expected, model


def compare_coh_txn(rep, where, exp, got):
    for field in PASS_FIELDS:
        if field in ("complement", "rotation") and not exp["found"]:
            continue
        want = exp[field]
        if field in ("complement",):
            want = int(bool(want))
        if got[field] != want:
            rep.fail(f"{where} {field}: expected {want}, observed {got[field]}")
    for k, name in enumerate(tm.COH_TAPS):
        if tuple(got["taps"][k]) != tuple(exp["taps"][k]):
            rep.fail(f"{where} sum {name}: expected {exp['taps'][k]}, observed {got['taps'][k]}")
    for field in ("half_first", "half_second"):
        if tuple(got[field]) != tuple(exp[field]):
            rep.fail(f"{where} {field}: expected {exp[field]}, observed {got[field]}")


def check_coh(logs):
    rep = Report("trkpipe_coh")
    for path in logs:
        log = read_log_kept(path)
        scen = os.path.basename(os.path.dirname(path))
        expected, model = model_coh(log)
        exp_ch, got_ch = by_channel(expected), by_channel(log["coh"])
        found = sum(1 for t in expected if t["found"] and t["epochs"] == 1 and not t["first"])
        long_windows = sum(1 for t in expected if t["epochs"] > 1)
        print(f"{scen}: {len(log['dumps'])} dumps, {len(expected)} windows expected, "
              f"{len(log['coh'])} observed, {model.stale} stale dumps dropped, "
              f"{long_windows} windows longer than one epoch, {found} sync results")
        for chan in sorted(set(exp_ch) | set(got_ch)):
            exp, got = exp_ch.get(chan, []), got_ch.get(chan, [])
            if len(exp) != len(got):
                rep.fail(f"{scen} chan {chan}: expected {len(exp)} windows, observed {len(got)}")
            for n, (e, g) in enumerate(zip(exp, got)):
                rep.compared += 1
                compare_coh_txn(rep, f"{scen} chan {chan} window {n} (tick {e['tick']})", e, g)
        if log["end"][0]:
            rep.fail(f"{scen}: {log['end'][0]} handshake assertion failures in the bench")
    check_replay(rep, logs, "coh", PASS_FIELDS + ("taps", "half_first", "half_second"))
    return rep.finish()


def check_disc(logs):
    rep = Report("trkpipe_disc")
    worst = {"phase_err": 0.0, "freq_err": 0.0, "code_err": 0.0, "mag": 0.0}
    for path in logs:
        log = read_log_kept(path)
        scen = os.path.basename(os.path.dirname(path))
        coh_ch, disc_ch = by_channel(log["coh"]), by_channel(log["disc"])
        for chan in sorted(set(coh_ch) | set(disc_ch)):
            ins, outs = coh_ch.get(chan, []), disc_ch.get(chan, [])
            if len(ins) != len(outs):
                rep.fail(f"{scen} chan {chan}: {len(ins)} windows in, {len(outs)} out")
            for n, (c, d) in enumerate(zip(ins, outs)):
                rep.compared += 1
                where = f"{scen} chan {chan} window {n} (tick {c['tick']})"
                for field in PASS_FIELDS:
                    if d[field] != c[field]:
                        rep.fail(f"{where} {field}: passed {c[field]}, observed {d[field]}")
                ref = tm.disc_reference(c)
                for field in ("power_p", "power_n"):
                    if d[field] != ref[field]:
                        rep.fail(f"{where} {field}: expected {ref[field]}, observed {d[field]}")
                wraps = {"phase_err": ref["four_quadrant"], "freq_err": True, "code_err": False}
                bounds = {"phase_err": tm.ANGLE_BOUND, "freq_err": tm.ANGLE_BOUND,
                          "code_err": tm.CODE_BOUND}
                for field, bound in bounds.items():
                    err = tm.angle_error(d[field], ref[field], wraps[field])
                    worst[field] = max(worst[field], err)
                    if err > bound:
                        rep.fail(f"{where} {field}: reference {ref[field]:.3f}, observed "
                                 f"{d[field]}, error {err:.3f} LSB over {bound}")
                for k, name in enumerate(("mag_ve", "mag_e", "mag_p", "mag_l", "mag_vl")):
                    err = abs(d[name] - ref["mags"][k])
                    limit = tm.magnitude_bound(ref["mags"][k])
                    worst["mag"] = max(worst["mag"], err - (limit - 2.0))
                    if err > limit:
                        rep.fail(f"{where} {name}: reference {ref['mags'][k]:.2f}, observed "
                                 f"{d[name]}, error {err:.2f} over {limit:.2f}")
    print("trkpipe_disc: largest errors against the double-precision definitions: "
          f"phase {worst['phase_err']:.3f}, frequency {worst['freq_err']:.3f} (2^-16 cycle), "
          f"code {worst['code_err']:.3f} (2^-14 chip), magnitude {worst['mag']:.3f} "
          "beyond the relative term; powers and passed fields exact")
    check_replay(rep, logs, "disc", PASS_FIELDS + DISC_RESULTS[:-1])
    return rep.finish()


CMD_FIELDS = ("op", "src", "chan", "gen", "apply_tick", "carr_rate", "code_rate", "carr_slew",
              "code_slew", "sec_slew")
FLOAT_BOUND = 0.51  # NCO units: the final rounding, plus aiding on the rounded carrier rate


def loop_constants():
    """Reset table, its unrounded gains in the same units, and the nominal
    rates and aiding ratios, from the table generator."""
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import gen_loop_coef as gen
    words, entries = gen.build_table()
    design = [0.0] * len(words)
    phase_scale = gen.NCO_PER_HZ * gen.PHASE_LSB * gen.FRAC
    code_scale = gen.NCO_PER_HZ * gen.CODE_LSB * gen.FRAC
    for (band, step), entry in entries.items():
        band_index = gen.BANDS.index(band)
        fll_scale = gen.PHASE_LSB / (gen.EPOCH_S[band] / 2.0) * gen.NCO_PER_HZ * gen.FRAC
        for slot, name in enumerate(gen.SLOTS):
            if name == "fll_kf":
                unit = fll_scale
            else:
                unit = code_scale if name.startswith("dll") else phase_scale
            design[(band_index * 8 + step) * gen.SLOTS_PER_ENTRY + slot] = (
                entry["gains"][name] * unit)
    const = gen.constants()
    nominal = {tm.BAND_E1: const["nominal_E1"], tm.BAND_E5A: const["nominal_E5a"]}
    aid = {tm.BAND_E1: const["aid_E1"], tm.BAND_E5A: const["aid_E5a"]}
    return words, design, nominal, aid


def check_slews(rep, scen, log):
    """Each slew of kg_lock against the window that caused it (lock section,
    Secondary sync and Side peaks)."""
    windows = {(t["chan"], t["tick"]): t for t in log["disc"]}
    count = 0
    for cmd in log["lock_cmd"]:
        rep.compared += 1
        count += 1
        tick = (cmd["apply_tick"] - tm.APPLY_DELAY) & 0xFFFFFFFF
        where = f"{scen} chan {cmd['chan']} slew (apply tick {cmd['apply_tick']})"
        window = windows.get((cmd["chan"], tick))
        if cmd["op"] != 1 or cmd["src"] != 1:
            rep.fail(f"{where}: op {cmd['op']} src {cmd['src']}, expected CmdSlew from SrcLock")
        if window is None:
            rep.fail(f"{where}: no window of the channel ends at tick {tick}")
            continue
        if cmd["gen"] != window["gen"]:
            rep.fail(f"{where}: generation {cmd['gen']}, window {window['gen']}")
        if cmd["code_slew"] != 0:
            side = cmd["code_slew"] in ((1 << 31) - 1, -(1 << 31))
            if not side or cmd["sec_slew"] or cmd["carr_slew"] or window["band"] != tm.BAND_E1:
                rep.fail(f"{where}: code slew {cmd['code_slew']} with sec {cmd['sec_slew']} "
                         f"carrier {cmd['carr_slew']} is no side-peak slew")
            continue
        if not window["found"]:
            rep.fail(f"{where}: sync slew for a window without sync.found")
            continue
        rotation = window["rotation"]
        want_sec = rotation - 100 if rotation > 63 else rotation
        want_carr = -(1 << 31) if window["complement"] else 0
        if cmd["sec_slew"] != want_sec or cmd["carr_slew"] != want_carr:
            rep.fail(f"{where}: sec {cmd['sec_slew']} carrier {cmd['carr_slew']}, expected "
                     f"{want_sec} and {want_carr} for rotation {rotation}, complement "
                     f"{window['complement']}")
    return count


def check_loop(logs):
    rep = Report("trkpipe_loop")
    words, design, nominal, aid = loop_constants()
    worst_carr = worst_code = 0.0
    worst_design = [0.0, 0.0]
    modes = [0, 0, 0, 0]
    firsts = 0
    for path in logs:
        log = read_log_kept(path)
        scen = os.path.basename(os.path.dirname(path))
        model = tm.LoopModel(words, nominal, aid)
        design_model = tm.LoopModel(words, nominal, aid, design)
        expected = []
        twins = []
        for txn in log["lock"]:
            cfg = log["cfg"][txn["chan"]]
            modes[txn["mode"]] += 1
            firsts += txn["first"]
            try:
                cmd, twin = model.window(txn, txn["mode"], cfg["pll3"], cfg["dll2"])
                _, design_twin = design_model.window(txn, txn["mode"], cfg["pll3"], cfg["dll2"])
            except KeyError as err:
                rep.fail(f"{scen} window at tick {txn['tick']}: {err}")
                continue
            if cmd is not None:
                for k, field in enumerate(("carr_rate", "code_rate")):
                    worst_design[k] = max(worst_design[k], abs(design_twin[k] - cmd[field]))
            if cmd is not None:
                expected.append(cmd)
                twins.append(twin)
        for cmd, twin in zip(expected, twins):
            cmd["twin"] = twin
        exp_ch, got_ch = by_channel(expected), by_channel(log["loop_cmd"])
        for chan in sorted(set(exp_ch) | set(got_ch)):
            exp, got = exp_ch.get(chan, []), got_ch.get(chan, [])
            if len(exp) != len(got):
                rep.fail(f"{scen} chan {chan}: expected {len(exp)} rate commands, "
                         f"observed {len(got)}")
            for n, (e, g) in enumerate(zip(exp, got)):
                rep.compared += 1
                where = f"{scen} chan {chan} command {n} (apply tick {e['apply_tick']})"
                for field in CMD_FIELDS:
                    if g[field] != e[field]:
                        rep.fail(f"{where} {field}: expected {e[field]}, observed {g[field]}")
                carr_err = abs(e["twin"][0] - e["carr_rate"])
                code_err = abs(e["twin"][1] - e["code_rate"])
                worst_carr = max(worst_carr, carr_err)
                worst_code = max(worst_code, code_err)
                if carr_err > FLOAT_BOUND or code_err > FLOAT_BOUND:
                    rep.fail(f"{where}: float64 loop differs by {carr_err:.4f} (carrier) and "
                             f"{code_err:.4f} (code) NCO units")
        slews = check_slews(rep, scen, log)
        for truth in log["truth"]:
            if int(truth[5]):
                rep.fail(f"{scen} chan {truth[0]}: {truth[5]} commands reached the signal "
                         "model after their apply tick")
        print(f"{scen}: {len(log['lock'])} windows into kg_loop, {len(expected)} commands "
              f"expected, {len(log['loop_cmd'])} observed, {slews} slews checked")
    hz = tm.TICK_HZ / 2.0**32
    print(f"trkpipe_loop: modes pull-in {modes[0]}, track {modes[1]}, coast {modes[2]}, "
          f"hold {modes[3]}; {firsts} first windows")
    print(f"trkpipe_loop: float64 loop against the fixed-point commands: largest difference "
          f"{worst_carr:.4f} NCO units ({worst_carr * hz * 1e3:.3f} mHz) carrier, "
          f"{worst_code:.4f} NCO units ({worst_code * hz:.4f} chip/s) code, bound {FLOAT_BOUND}")
    print(f"trkpipe_loop: float64 loop with the unrounded design gains: largest difference "
          f"{worst_design[0]:.4f} units carrier, {worst_design[1]:.4f} units code (not bounded)")
    check_replay(rep, logs, "loop_cmd", CMD_FIELDS)
    check_replay(rep, logs, "lock_cmd", CMD_FIELDS)
    check_replay(rep, logs, "lock", PASS_FIELDS + DISC_RESULTS[:-1] + ("mode",))
    return rep.finish()


REPLAY_PAIRS = (("replay", "random"),)


def check_replay(rep, logs, key, fields):
    """The replayed dumps must give the live run's transactions, whatever the
    timing."""
    by_name = {os.path.basename(os.path.dirname(p)): p for p in logs}
    for replay, live in REPLAY_PAIRS:
        if replay not in by_name or live not in by_name:
            rep.fail(f"replay comparison {replay} against {live}: log missing")
            continue
        got = by_channel(read_log_kept(by_name[replay])[key])
        want = by_channel(read_log_kept(by_name[live])[key])
        for chan in sorted(set(got) | set(want)):
            a, b = want.get(chan, []), got.get(chan, [])
            if len(a) != len(b):
                rep.fail(f"{replay} chan {chan}: {len(b)} {key} records, live run {len(a)}")
            for n, (x, y) in enumerate(zip(a, b)):
                rep.compared += 1
                diff = [f for f in fields if x[f] != y[f]]
                if diff:
                    rep.fail(f"{replay} chan {chan} {key} {n}: {', '.join(diff)} differ from "
                             "the live run")


def check_verdict(logs):
    """Rules on what kg_lock tells kg_coh and kg_meas about the secondary
    phase. coh_ctrl.restart is high for exactly the first dump of the channel
    after each sync slew. A run (one generation of a channel) takes its secondary phase only
    from its own sync: no dump after the run's first one may arrive with
    coh_ctrl.synced high before a window of the run was matched. No window
    wiped with a secondary phase other than the signal's may get a good
    verdict, and neither may the window whose match decides the sync, because
    its slew applies only 2,048 ticks after it. The truth comes from the
    signal model, so replayed runs are skipped."""
    rep = Report("trkpipe_verdict")
    for path in logs:
        log = read_log(path)
        scen = os.path.basename(os.path.dirname(path))
        if not log["sec"]:
            continue
        offset = {(c, g, t): o for c, g, t, o, _ in log["sec"]}
        phase = {(c, g, t): p for c, g, t, _, p in log["sec"]}
        beyond = decided = 0

        # Sync taken over from an earlier run
        model = tm.CohModel()
        matched = set()
        carried = {}
        deciding = set()
        for d in log["dumps"]:
            run = (d["chan"], d["gen"])
            if d["ctrl"]["synced"] and not d["first"] and run not in matched:
                carried.setdefault(run, []).append(d["tick"])
            txn = model.dump(d, d["ctrl"], log["cfg"][d["chan"]]["sync_max"])
            if txn is not None and txn["found"] and not d["ctrl"]["synced"]:
                matched.add(run)
                deciding.add((d["chan"], d["gen"], d["tick"]))
        for (chan, gen), ticks in sorted(carried.items()):
            rep.fail(f"{scen} chan {chan} gen {gen}: {len(ticks)} dumps from tick {ticks[0]} on "
                     "arrive with coh_ctrl.synced high although no window of this run was "
                     "matched")
        rep.compared += len(log["dumps"])

        # One restart, on the first dump after each sync slew
        restarts = [(d["chan"], d["gen"], d["cycle"]) for d in log["dumps"]
                    if d["ctrl"]["restart"]]
        expected = []
        for cmd in log["lock_cmd"]:
            if cmd["code_slew"]:
                continue
            later = [d for d in log["dumps"] if d["chan"] == cmd["chan"]
                     and d["gen"] == cmd["gen"] and d["cycle"] > cmd["cycle"]]
            if later:
                expected.append((cmd["chan"], cmd["gen"], later[0]["cycle"]))
        for item in sorted(set(restarts) ^ set(expected)):
            side = "without" if item in restarts else "missing after"
            rep.fail(f"{scen} chan {item[0]} gen {item[1]}: restart {side} a sync slew "
                     f"(dump accepted in cycle {item[2]})")

        # Good verdicts on a wrong secondary phase
        ticks = {}
        for d in log["dumps"]:
            ticks.setdefault((d["chan"], d["gen"]), []).append(d["tick"])
        windows = {(w["chan"], w["gen"], w["tick"]): w for w in log["coh"]}
        good = bad = 0
        for fields in log["other"]:
            if fields[0] != "VERDICT" or fields[4] != "1":
                continue
            chan, gen, tick = int(fields[1]), int(fields[2]), int(fields[3])
            good += 1
            window = windows.get((chan, gen, tick))
            if window is None:
                rep.fail(f"{scen} chan {chan}: good verdict at tick {tick} without a window")
                continue
            run = ticks[(chan, gen)]
            end = run.index(tick)
            covered = run[end - window["epochs"] + 1:end + 1]
            if (chan, gen, tick) in deciding:
                decided += 1
                rep.fail(f"{scen} chan {chan} gen {gen}: good verdict for the window ending at "
                         f"tick {tick}, which orders the sync slew")
                continue
            if max(abs(phase[(chan, gen, t)]) for t in covered) > 1.0 / 6.0:
                beyond += 1
            wrong = [offset[(chan, gen, t)] for t in covered if offset[(chan, gen, t)]]
            if wrong:
                bad += 1
                rep.fail(f"{scen} chan {chan} gen {gen}: good verdict for the window ending at "
                         f"tick {tick}, wiped with the secondary code {wrong[0]} chips off")
        print(f"{scen}: {len(matched)} runs matched, {len(carried)} runs with a carried-over "
              f"sync, {good} good verdicts, {bad} on windows with a wrong secondary phase")
        print(f"{scen}: {decided} good verdicts on windows that decide a sync; for "
              f"information, {beyond} others cover an epoch whose true mean phase error "
              "exceeds 60 degrees")
    return rep.finish()


def run(kind, logs):
    tm.self_check()
    if kind == "coh":
        return check_coh(logs)
    if kind == "disc":
        return check_disc(logs)
    if kind == "loop":
        return check_loop(logs)
    if kind == "verdict":
        return check_verdict(logs)
    raise SystemExit(f"trkpipe: unknown check {kind}")
