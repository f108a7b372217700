"""Constants and packed-struct layouts of kg_pkg, for building and reading bus words."""

TICK_MASK = (1 << 32) - 1
ApplyDelay = 2048

E1_CODE_LEN = 4092
E5_CODE_LEN = 10230
BAND_E1 = 0
BAND_E5A = 1

DUMP_MAX = (1 << 23) - 1
SAMPLE_MAX = 7

TAP_VE, TAP_E, TAP_P, TAP_L, TAP_VL, TAP_DP, TAP_N, TAP_NE, TAP_NL = range(9)
TAP_NAMES = ("ve", "e", "p", "l", "vl", "dp", "n", "ne", "nl")
NUM_TAPS = 9

# Tap offsets in sixty-fourths of a chip, negative toward early
OFFSET_ONE_CHIP = 64
TAP_SET_STANDARD = 0
TAP_SET_MULTIPATH = 1
DLL_STANDARD, DLL_NARROW, DLL_DOUBLE_DELTA = range(3)

CMD_RATE, CMD_SLEW, CMD_LOAD, CMD_START, CMD_STOP, CMD_TAPSET = range(6)
SRC_LOOP, SRC_LOCK, SRC_LOAD, SRC_HOST = range(4)

# Command ports of kg_corr in the order the testbench numbers them
CMD_PORTS = ("loop", "lock", "handover", "acq", "host")


def code_length(band):
    return E1_CODE_LEN if band == BAND_E1 else E5_CODE_LEN


def carr_cos(index):
    table = (6, 6, 5, 5, 4, 3, 2, 1, -1, -2, -3, -4, -5, -5, -6, -6,
             -6, -6, -5, -5, -4, -3, -2, -1, 1, 2, 3, 4, 5, 5, 6, 6)
    return table[index & 31]


def carr_sin(index):
    return carr_cos((index - 8) & 31)


COS_TABLE = tuple(carr_cos(k) for k in range(32))
SIN_TABLE = tuple(carr_sin(k) for k in range(32))


class Struct:
    """A packed struct: fields listed MSB first as (name, width, signed) or (name, Struct) or
    (name, Struct, count) for a packed array whose highest index is the most significant."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = 0
        for field in fields:
            self.width += self._field_width(field)

    @staticmethod
    def _field_width(field):
        if isinstance(field[1], Struct):
            count = field[2] if len(field) > 2 else 1
            return field[1].width * count
        return field[1]

    def pack(self, values):
        word = 0
        for field in self.fields:
            name = field[0]
            if isinstance(field[1], Struct):
                sub = field[1]
                if len(field) > 2:
                    items = values.get(name, [{}] * field[2])
                    for index in reversed(range(field[2])):
                        word = (word << sub.width) | sub.pack(items[index])
                else:
                    word = (word << sub.width) | sub.pack(values.get(name, {}))
            else:
                width = field[1]
                word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        position = self.width
        for field in self.fields:
            name = field[0]
            width = self._field_width(field)
            position -= width
            chunk = (word >> position) & ((1 << width) - 1)
            if isinstance(field[1], Struct):
                sub = field[1]
                if len(field) > 2:
                    items = []
                    for index in range(field[2]):
                        items.append(sub.unpack((chunk >> (index * sub.width)) & ((1 << sub.width) - 1)))
                    values[name] = items
                else:
                    values[name] = sub.unpack(chunk)
            else:
                signed = len(field) > 2 and field[2]
                if signed and chunk >> (width - 1):
                    chunk -= 1 << width
                values[name] = chunk
        return values


NcoState = Struct("kg_nco_state_t", [
    ("carr_cycles", 32, True),
    ("carr_phase", 32),
    ("carr_rate", 32, True),
    ("code_period", 16),
    ("code_sec", 7),
    ("code_chip", 14),
    ("code_frac", 32),
    ("code_rate", 32),
])

CodeCfg = Struct("kg_code_cfg_t", [
    ("band", 1),
    ("code_slot", 5),
    ("lfsr_set", 3),
    ("seed_pilot_a", 14),
    ("seed_pilot_b", 14),
    ("seed_data_a", 14),
    ("seed_data_b", 14),
    ("sec_len_pilot", 7),
    ("sec_len_data", 7),
])

TapOffsets = Struct("kg_tap_offsets_t", [
    ("ve", 8, True),
    ("e", 8, True),
    ("ne", 8, True),
    ("nl", 8, True),
    ("l", 8, True),
    ("vl", 8, True),
])

CorrCfg = Struct("kg_corr_cfg_t", [("taps_std", TapOffsets), ("taps_mp", TapOffsets)])

NcoCmd = Struct("kg_nco_cmd_t", [
    ("op", 3),
    ("src", 2),
    ("chan", 6),
    ("gen", 8),
    ("apply_tick", 32),
    ("carr_rate", 32, True),
    ("code_rate", 32),
    ("carr_slew", 32, True),
    ("code_slew", 32, True),
    ("sec_slew", 7, True),
    ("tap_set", 1),
    ("code", CodeCfg),
    ("nco", NcoState),
])

ChanCfg = Struct("kg_chan_cfg_t", [
    ("band", 1),
    ("code_slot", 5),
    ("lfsr_set", 3),
    ("seed_pilot_a", 14),
    ("seed_pilot_b", 14),
    ("seed_data_a", 14),
    ("seed_data_b", 14),
    ("off_ve", 8, True),
    ("off_e", 8, True),
    ("off_l", 8, True),
    ("off_vl", 8, True),
    ("sec_len_pilot", 7),
    ("sec_len_data", 7),
    ("partner", 6),
    ("band_offset", 16, True),
    ("ti_target", 3),
    ("coast_limit", 8),
    ("pll_third_order", 1),
    ("dll_second_order", 1),
    ("sync_max_errors", 5),
    ("mp_off_e", 8, True),
    ("mp_off_ne", 8, True),
    ("mp_off_nl", 8, True),
    ("mp_off_l", 8, True),
    ("dll_mode", 2),
    ("dll_gain", 16),
    ("mp_entry_windows", 8),
])

Cplx24 = Struct("kg_cplx24_t", [("i", 24, True), ("q", 24, True)])

Dump = Struct("kg_dump_t", [
    ("chan", 6),
    ("gen", 8),
    ("first", 1),
    ("band", 1),
    ("tick", 32),
    ("sec_chip", 1),
    ("sec_index", 7),
    ("blank_count", 17),
    ("sat", 1),
    ("tap_set", 1),
    ("carr_rate", 32, True),
    ("code_rate", 32),
    ("taps", Cplx24, NUM_TAPS),
    ("half_prompt", Cplx24),
])

ProbeRsp = Struct("kg_probe_rsp_t", [
    ("chan", 6),
    ("gen", 8),
    ("active", 1),
    ("band", 1),
    ("tap_set", 1),
    ("tick", 32),
    ("nco", NcoState),
])

Sample = Struct("kg_sample_t", [("i", 4, True), ("q", 4, True), ("blank", 1)])

TickSample = Struct("kg_tick_sample_t", [("tick", 32), ("e1", Sample), ("e5a", Sample)])

Prompt = Struct("kg_prompt_t", [
    ("chan", 6),
    ("gen", 8),
    ("tick", 32),
    ("sec_chip", 1),
    ("pilot", Cplx24),
    ("data", Cplx24),
])


def default_cfg(band=BAND_E1, code_slot=0):
    cfg = {field[0]: 0 for field in ChanCfg.fields}
    cfg["band"] = band
    cfg["code_slot"] = code_slot
    if band == BAND_E1:
        cfg.update(off_ve=-32, off_e=-16, off_l=16, off_vl=32, sec_len_pilot=25, sec_len_data=0,
                   mp_off_e=-6, mp_off_ne=-3, mp_off_nl=3, mp_off_l=6)
    else:
        cfg.update(off_ve=0, off_e=-32, off_l=32, off_vl=0, sec_len_pilot=100, sec_len_data=20,
                   mp_off_e=-12, mp_off_ne=-6, mp_off_nl=6, mp_off_l=12)
    return cfg


def code_of(cfg):
    """The code fields of a channel configuration, as a start or load carries them."""
    return {field[0]: cfg[field[0]] for field in CodeCfg.fields}


def corr_cfg_of(cfg):
    """The engine's view of a channel configuration. The standard set takes NE and NL from the
    multipath set, and both sets keep the standard VE and VL."""
    return {
        "taps_std": {"ve": cfg["off_ve"], "e": cfg["off_e"], "ne": cfg["mp_off_ne"],
                     "nl": cfg["mp_off_nl"], "l": cfg["off_l"], "vl": cfg["off_vl"]},
        "taps_mp": {"ve": cfg["off_ve"], "e": cfg["mp_off_e"], "ne": cfg["mp_off_ne"],
                    "nl": cfg["mp_off_nl"], "l": cfg["mp_off_l"], "vl": cfg["off_vl"]},
    }
