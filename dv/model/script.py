# ---------------------------------------------------------------------------
# script.py  Register map and testbench script writer
# ---------------------------------------------------------------------------

import os

import numpy as np

import channel
import checker

REG = {
    "ID": 0x000, "VERSION": 0x004, "CONTROL": 0x008, "STATUS": 0x00C,
    "IRQ_STATUS": 0x010, "IRQ_ENABLE": 0x014, "CHANNEL_ID": 0x018,
    "DET_LATENCY": 0x01C, "QUEUE_WORD0": 0x020, "QUEUE_WORD7": 0x03C,
    "QUEUE_STATUS": 0x040,
    "FE_DC": 0x100, "FE_GAIN": 0x104, "FE_AGC": 0x108, "FE_AGC_LEN": 0x10C,
    "FE_ASYM": 0x110, "TR_STEP": 0x114, "TR_GAIN": 0x118, "TR_ACQ": 0x11C,
    "TR_FIT": 0x120, "TR_OFFSET": 0x124, "TR_GEAR": 0x128, "EQ_TAP0": 0x130,
    "EQ_CTRL": 0x158,
    "TARGET_GAIN": 0x15C, "TARGET_TAP0": 0x160, "SYNC_MARK": 0x170,
    "SYNC_CTRL": 0x174, "SYNC_WINDOW": 0x178, "CHK_VERIFY": 0x180,
    "CHK_SLIP": 0x184, "CHK_LIMITS": 0x188, "CHK_LOCK_BITS": 0x18C,
    "EVENT_GAP": 0x190, "USER_LEN": 0x194, "DEFAULTS": 0x198, "HIST_MAP": 0x1A0,
    "CAP_LEVEL": 0x1A8, "CAP_POSITION": 0x1AC, "DMA_WINDOW0": 0x200,
    "RING_WR": 0x250, "RING_RD": 0x254, "COUNTER0": 0x300,
    "USER_PATTERN": 0x800,
}

# Setup registers and their reset values
SETUP_RESET = {
    "FE_DC": 0x00000C01, "FE_GAIN": 0x00000100, "FE_AGC": 0x00C80801,
    "FE_AGC_LEN": 0x00000100, "FE_ASYM": 0, "TR_STEP": 0x20000000,
    "TR_GAIN": 0x10060E06, "TR_ACQ": 0x00010100, "TR_FIT": 0x00F00008,
    "TR_OFFSET": 0, "TR_GEAR": 0x00000400, "EQ_CTRL": 0x00000D04,
    "TARGET_GAIN": 64,
    "SYNC_MARK": 0x1ACFFC1D, "SYNC_CTRL": 3, "SYNC_WINDOW": 0x08000000,
    "CHK_VERIFY": 64, "CHK_SLIP": 0x00400400, "CHK_LIMITS": 0x00040404,
    "CHK_LOCK_BITS": 100000, "EVENT_GAP": 4, "USER_LEN": 4096,
    "HIST_MAP": 0x00000002, "CAP_LEVEL": 0, "CAP_POSITION": 0,
}
for _i in range(10):
    SETUP_RESET[f"EQ_TAP{_i}"] = 256 if _i == 4 else 0
for _i, _v in enumerate((64, 64, -64, -64)):
    SETUP_RESET[f"TARGET_TAP{_i}"] = _v & 0x3FF

OKAY = 0
SLVERR = 2

OPCODE = {"measure": 1, "average": 2, "scope": 3, "stream": 4, "histo": 5, "abort": 6}
RECORD_BYTES = 256
RING_BASE = 0x12_3456_0000
WORD_MASK = 0xFFFF_FFFF


def reg_address(name):
    if name.startswith("EQ_TAP") and name != "EQ_TAP0":
        return REG["EQ_TAP0"] + 4 * int(name[6:])
    if name.startswith("TARGET_TAP") and name != "TARGET_TAP0":
        return REG["TARGET_TAP0"] + 4 * int(name[10:])
    return REG[name]


def hex_word(value, bits=64):
    return f"{value & ((1 << bits) - 1):x}"


def descriptor(opcode, words=(), channel_number=0, wait_index=False, commit=False, cookie=0):
    head = (OPCODE[opcode] if isinstance(opcode, str) else opcode) & 0xFF
    head |= (channel_number & 3) << 8
    head |= int(wait_index) << 12
    head |= int(commit) << 13
    head |= (cookie & 0xFFFF) << 16
    out = [head] + list(words) + [0] * (7 - len(words))
    return out[:8]


def measure_words(pattern, target, bits, adapt=True):
    word1 = checker.PATTERN_CODE[pattern] | (checker.TARGET_CODE[target] << 4) | (int(adapt) << 8)
    return [word1, bits & WORD_MASK, (bits >> 32) & 0xFFFF]


class Script:
    """Lines of the testbench script and the records they expect."""

    def __init__(self):
        self.lines = []
        self.records = 0
        self.ring_slots = 0

    def add(self, *fields):
        self.lines.append(" ".join(str(f) for f in fields))

    def comment(self, text):
        self.lines.append(f"# {text}")

    def print(self, text):
        self.add("print", text)

    def timeout(self, cycles):
        self.add("timeout", hex_word(cycles))

    def reset(self, cycles=8):
        self.add("reset", hex_word(cycles))
        self.records = 0

    def wr(self, address, data, resp=OKAY):
        if isinstance(address, str):
            address = reg_address(address)
        self.add("wr", hex_word(address), hex_word(data, 32), resp)

    def rd(self, address, expected, mask=WORD_MASK, resp=OKAY):
        if isinstance(address, str):
            address = reg_address(address)
        self.add("rd", hex_word(address), hex_word(expected, 32), hex_word(mask, 32), resp)

    def push(self, words, resp=OKAY):
        self.add("push", *(hex_word(w, 32) for w in words), resp)

    def livecnt(self, number, index):
        self.add("livecnt", hex_word(number), hex_word(index))

    def live(self, index):
        self.add("live", hex_word(index))

    def rdcnt(self, index, value):
        self.add("rdcnt", hex_word(index), hex_word(value, 48))

    def play(self):
        self.add("play")

    def wait_line(self, line):
        self.add("wait_line", hex_word(line))

    def wait_play(self):
        self.add("wait_play")

    def idle(self, cycles):
        self.add("idle", hex_word(cycles))

    def ring(self, count, timeout=200000):
        self.add("ring", hex_word(count), hex_word(timeout))

    def rec(self, number, word, value, mask=WORD_MASK):
        self.add("rec", hex_word(number), hex_word(word), hex_word(value, 32), hex_word(mask, 32))

    def cnt(self, number, index, value):
        self.add("cnt", hex_word(number), hex_word(index), hex_word(value, 48))

    def cntrange(self, number, index, low, high):
        self.add("cntrange", hex_word(number), hex_word(index), hex_word(low, 48),
                 hex_word(high, 48))

    def snr(self, number, model_db, tolerance_db):
        self.add("snr", hex_word(number), hex_word(int(round(model_db * 1000))),
                 hex_word(int(round(tolerance_db * 1000))))

    def ber(self, number, model_errors, percent):
        self.add("ber", hex_word(number), hex_word(model_errors), hex_word(percent))

    def axi_ready(self, percent):
        self.add("axi_ready", hex_word(percent))

    def axi_error(self, responses_ahead):
        self.add("axi_error", hex_word(responses_ahead))

    def irq(self, level):
        self.add("irq", level)

    def wr_line(self, line, address, data):
        if isinstance(address, str):
            address = reg_address(address)
        self.add("wr_line", hex_word(line), hex_word(address), hex_word(data, 32))

    def dump(self):
        self.add("dump")

    def show(self, number, index, model_value):
        self.add("show", hex_word(number), hex_word(index), hex_word(model_value, 48))

    def end(self):
        self.add("end")

    # -----------------------------------------------------------------------
    # Memory images
    # -----------------------------------------------------------------------
    def mem(self, address, words, name):
        self.add("mem", hex_word(address), hex_word(words), name)

    def memrange(self, address, words, name):
        self.add("memrange", hex_word(address), hex_word(words), name)

    def memtol(self, address, words, name, tolerance):
        self.add("memtol", hex_word(address), hex_word(words), name, hex_word(tolerance))

    def memslide(self, address, words, name, low, high):
        self.add("memslide", hex_word(address), hex_word(words), name, hex_word(low),
                 hex_word(high))

    def recrange(self, number, word, low, high):
        self.add("recrange", hex_word(number), hex_word(word), hex_word(low, 32),
                 hex_word(high, 32))

    def dump_memory(self, address, words, name):
        self.add("dump", hex_word(address), hex_word(words), name)

    def nowrite(self, address, length):
        self.add("nowrite", hex_word(address), hex_word(length))

    def forget(self, address, length):
        self.add("forget", hex_word(address), hex_word(length))

    # -----------------------------------------------------------------------
    # Composite steps
    # -----------------------------------------------------------------------
    def record_ring(self, slots=64, base=RING_BASE):
        window = REG["DMA_WINDOW0"] + 16 * 4
        self.wr(window, base & WORD_MASK)
        self.wr(window + 4, base >> 32)
        self.wr(window + 8, slots * RECORD_BYTES)
        self.ring_slots = slots

    def setup(self, values):
        for name, value in values.items():
            self.wr(name, value)

    def next_record(self):
        number = self.records
        self.records += 1
        return number

    def expect_head(self, number, opcode, status, cookie, flags=0, flags_mask=0xF07):
        opcode_value = OPCODE[opcode] if isinstance(opcode, str) else opcode
        status_value = checker.STATUS[status] if isinstance(status, str) else status
        self.rec(number, 0, opcode_value | (status_value << 8) | ((cookie & 0xFFFF) << 16))
        self.rec(number, 1, flags, flags_mask)
        self.rec(number, 2, number, 0xFFFF)

    def expect_zero_counters(self, number):
        for i in range(checker.COUNTERS):
            self.cnt(number, i, 0)

    def expect_counters(self, number, measure, mse_bounds=None, ranges=None):
        """Counters of a record from the model; MSE is checked for sign only."""
        ranges = ranges or {}
        for i, name in enumerate(checker.COUNTER_NAMES):
            if name in ranges:
                low, high = ranges[name]
                self.cntrange(number, i, low, high)
            elif name == "MSE":
                checked = measure.counter("CHECKED")
                if mse_bounds is not None:
                    self.cntrange(number, i, *mse_bounds)
                elif checked:
                    self.cntrange(number, i, 1, checked * 4096)
                else:
                    self.cnt(number, i, 0)
            else:
                self.cnt(number, i, measure.counters[i] & ((1 << 48) - 1))
        saturated = sum(1 << i for i, s in enumerate(measure.saturated) if s)
        self.rec(number, 3, saturated)
        for word in range(59, 64):
            self.rec(number, word, 0)

    def write(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines))
            handle.write("\n")


def write_case(build_dir, script, stimulus=None, notes=None):
    os.makedirs(build_dir, exist_ok=True)
    script.write(os.path.join(build_dir, "script.txt"))
    if stimulus is None:
        stimulus = channel.Stimulus(samples=np.zeros(64 * channel.LANES, dtype=np.int16),
                                    gate=np.zeros(64, dtype=np.uint8),
                                    index=np.zeros(64, dtype=np.uint8),
                                    valid=np.ones(64, dtype=np.uint8))
    channel.write_cycle_file(os.path.join(build_dir, "stim.hex"), stimulus)
    if notes:
        with open(os.path.join(build_dir, "model.txt"), "w") as handle:
            for key, value in notes.items():
                handle.write(f"{key} {value}\n")


def write_image(build_dir, name, values, masks=None):
    """Words for mem, memtol or memrange, one line each: value and mask, or low and high."""
    os.makedirs(build_dir, exist_ok=True)
    with open(os.path.join(build_dir, name), "w") as handle:
        for k, value in enumerate(values):
            if masks is None:
                handle.write(f"{int(value) & WORD_MASK:08x}\n")
            else:
                handle.write(f"{int(value) & WORD_MASK:08x} {int(masks[k]) & WORD_MASK:08x}\n")


def read_image(path):
    """Words of a dump, None where the testbench found nothing written."""
    with open(path) as handle:
        return [None if line.startswith("x") else int(line, 16)
                for line in (raw.strip() for raw in handle) if line]

