"""Case directories in the format of the verification page."""

import os
from dataclasses import dataclass, field

import numpy as np

from .common import FFT_SIZES, N_ANT, f0_phase_word, sample_rate, split_word, to_signed
from .fram import FramConfig
from .ingress import IngressConfig

TRK_WINDOW = 0x1C0


def _rm_default():
    return dict(enable=0, rb_start=0, rb_count=0, rb_period=1, sc_mask=0, sym_mask=0)


@dataclass
class Descriptor:
    """Slot descriptor with the fields of the interface page (``slot_desc_t``).

    qam: 0 QPSK, 1 16QAM, 2 64QAM, 3 256QAM. dmrs_type: 0 type 1, 1 type 2.
    ports: four DMRS ports, layer v uses antenna port 1000 + ports[v]. rm: four
    rate-matching patterns as dicts (enable, rb_start, rb_count, rb_period, sc_mask,
    sym_mask).
    """

    abs_slot: int = 0
    tag: int = 0
    time_mode: int = 0
    rb_start: int = 0
    rb_count: int = 1
    sym_start: int = 0
    sym_count: int = 14
    layers: int = 1
    qam: int = 0
    dmrs_type: int = 0
    dmrs_double: int = 0
    cdm_no_data: int = 1
    prg_size: int = 0
    n_scid: int = 0
    dmrs_sym_mask: int = 1 << 2
    ssb_sym_mask: int = 0
    ports: list = field(default_factory=lambda: [0, 1, 2, 3])
    n_id: int = 0
    ssb_rb_start: int = 0
    ssb_rb_count: int = 0
    ref_rb: int = 0
    rm: list = field(default_factory=lambda: [_rm_default() for _ in range(4)])

    def words(self):
        """The sixteen 32-bit staging words."""
        w = [0] * 16
        w[0] = (self.abs_slot & 0x7FFF) | (self.tag & 0xFF) << 16 | (self.time_mode & 1) << 24
        w[1] = (self.rb_start & 0x1FF) | (self.rb_count & 0x1FF) << 16
        w[2] = ((self.sym_start & 0xF) | (self.sym_count & 0xF) << 4 | (self.layers & 7) << 8
                | (self.qam & 3) << 12 | (self.dmrs_type & 1) << 16
                | (self.dmrs_double & 1) << 17 | (self.cdm_no_data & 3) << 20
                | (self.prg_size & 3) << 24 | (self.n_scid & 1) << 28)
        w[3] = (self.dmrs_sym_mask & 0x3FFF) | (self.ssb_sym_mask & 0x3FFF) << 16
        w[4] = sum((p & 0xF) << (4 * v) for v, p in enumerate(self.ports)) | (self.n_id & 0xFFFF) << 16
        w[5] = (self.ssb_rb_start & 0x1FF) | (self.ssb_rb_count & 0x1F) << 16
        w[6] = self.ref_rb & 0x1FFF
        for p, pattern in enumerate(self.rm):
            w[7 + 2 * p] = ((pattern["rb_start"] & 0x1FF) | (pattern["rb_count"] & 0x1FF) << 16
                            | (pattern["rb_period"] & 0xF) << 25 | (pattern["enable"] & 1) << 31)
            w[8 + 2 * p] = (pattern["sc_mask"] & 0xFFF) | (pattern["sym_mask"] & 0x3FFF) << 16
        return w

    @classmethod
    def from_words(cls, w):
        w = [int(x) for x in w]
        rm = []
        for p in range(4):
            lo = w[7 + 2 * p]
            hi = w[8 + 2 * p]
            rm.append(dict(rb_start=lo & 0x1FF, rb_count=(lo >> 16) & 0x1FF,
                           rb_period=(lo >> 25) & 0xF, enable=(lo >> 31) & 1,
                           sc_mask=hi & 0xFFF, sym_mask=(hi >> 16) & 0x3FFF))
        return cls(abs_slot=w[0] & 0x7FFF, tag=(w[0] >> 16) & 0xFF, time_mode=(w[0] >> 24) & 1,
                   rb_start=w[1] & 0x1FF, rb_count=(w[1] >> 16) & 0x1FF,
                   sym_start=w[2] & 0xF, sym_count=(w[2] >> 4) & 0xF, layers=(w[2] >> 8) & 7,
                   qam=(w[2] >> 12) & 3, dmrs_type=(w[2] >> 16) & 1,
                   dmrs_double=(w[2] >> 17) & 1, cdm_no_data=(w[2] >> 20) & 3,
                   prg_size=(w[2] >> 24) & 3, n_scid=(w[2] >> 28) & 1,
                   dmrs_sym_mask=w[3] & 0x3FFF, ssb_sym_mask=(w[3] >> 16) & 0x3FFF,
                   ports=[(w[4] >> (4 * v)) & 0xF for v in range(4)], n_id=(w[4] >> 16) & 0xFFFF,
                   ssb_rb_start=w[5] & 0x1FF, ssb_rb_count=(w[5] >> 16) & 0x1F,
                   ref_rb=to_signed(w[6], 13), rm=rm)

    @property
    def qm(self):
        """Bits per symbol of the modulation."""
        return 2 * (self.qam + 1)

    def dmrs_symbols(self):
        return [l for l in range(14) if self.dmrs_sym_mask >> l & 1]

    def occasions(self):
        """Occasions as lists of symbols, in time order."""
        out = []
        skip = False
        for l in range(14):
            if skip:
                skip = False
                continue
            if self.dmrs_sym_mask >> l & 1:
                out.append([l, l + 1] if self.dmrs_double else [l])
                skip = bool(self.dmrs_double)
        return out


# Command fields: name -> list of field kinds, "d" decimal, "h" hexadecimal, "s" word
COMMANDS = {
    "carrier": "ddddfd",
    "ingress": "dhh",
    "timing": "dd",
    "abs_slot": "d",
    "drift": "h",
    "chest": "d",
    "noise_floor": "h",
    "llr_scale": "h",
    "ring": "hd",
    "pace": "d",
    "hold": "dd",
    "axi": "ddd",
    "desc": "h" * 16,
    "wait": "d",
    "replay": "d",
    "latency": "d",
    "slip": "s",
    "track": "hhhhhhhh",
    "loops": "ddd",
    "soft_reset": "",
    "hard_reset": "",
    "write": "hh",
    "read": "hhh",
    "end": "",
}


class Scenario:
    """Ordered firmware calls and stimulus events of a case.

    Each entry is (command, args, comment). Builder methods append commands and return
    self. ``text()`` writes scenario.txt, ``Scenario.parse()`` reads it back.
    """

    def __init__(self):
        self.commands = []
        self.header = []

    def add(self, command, *args, comment=None):
        self.commands.append((command, list(args), comment))
        return self

    def note(self, line):
        """Comment line at the top of scenario.txt."""
        self.header.append(line)
        return self

    def carrier(self, n_fft, n_rb, f0_phase=0, ssb_center=0, f0_hz=None):
        """The call pxo_carrier in its own terms: FFT points, 30 kHz, RBs, four antennas, f0.

        Without ``f0_hz`` the line names the lowest carrier frequency whose F0_PHASE word is
        ``f0_phase``, because the block sees f0 only through that word.
        """
        if f0_hz is None:
            f0_hz = round((f0_phase & 0xFFFFFFFF) * sample_rate(n_fft) / 2.0 ** 32, 6)
        if f0_phase_word(f0_hz, n_fft) != f0_phase & 0xFFFFFFFF and f0_phase:
            raise ValueError("f0 %.6f Hz does not give F0_PHASE %08x" % (f0_hz, f0_phase))
        return self.add("carrier", n_fft, 30, n_rb, N_ANT, f0_hz, ssb_center)

    def ingress(self, dc_enable=1, gain=0x1000, nco_freq=0):
        return self.add("ingress", dc_enable, gain, nco_freq & 0xFFFFFFFF)

    def timing(self, grid_offset, backoff):
        return self.add("timing", grid_offset, backoff)

    def abs_slot(self, slot):
        return self.add("abs_slot", slot)

    def pace(self, clocks):
        return self.add("pace", clocks)

    def hold(self, port, vectors):
        return self.add("hold", port, vectors)

    def ring(self, base, size):
        return self.add("ring", base, size)

    def desc(self, descriptor, comment=None):
        return self.add("desc", *descriptor.words(), comment=comment)

    def enable(self, line=None):
        return self.add("enable", *([] if line is None else [line]))

    def wait(self, vector, comment=None):
        return self.add("wait", vector, comment=comment)

    def slip(self, kind, comment=None):
        assert kind in ("advance", "retard")
        return self.add("slip", kind, comment=comment)

    def track(self, regs):
        """Write the tracking window: TRK_FLL_GAIN, TRK_DLL_GAIN, TRK_CP_THR, the three
        downlink masks and TRK_DLL_TARGET, then TRK_CTRL.

        Gains that the bandwidth rule gives for whole-Hz bandwidths go through the call
        pxo_track: the threshold, masks and target are written first, then a ``loops`` line.
        """
        loops = regs.loop_call()
        if loops is not None:
            for offset, value in ((0xC, regs.cp_thr), (0x10, regs.dl_slots),
                                  (0x14, regs.dl_special), (0x18, regs.dl_syms),
                                  (0x1C, regs.dll_target & 0xFFFF)):
                self.add("write", TRK_WINDOW + offset, value)
            return self.add("loops", *loops)
        return self.add("track", regs.fll_en | regs.dll_en << 1, regs.kp_f | regs.ki_f << 16,
                        regs.kp_t | regs.ki_t << 16, regs.cp_thr, regs.dl_slots, regs.dl_special,
                        regs.dl_syms, regs.dll_target & 0xFFFF)

    def replay(self, vectors):
        """Send antenna.hex cyclically until ``vectors`` vectors have gone out."""
        return self.add("replay", vectors)

    def latency(self, clocks):
        """Check every slot's last LLR against its last sample, within ``clocks``."""
        return self.add("latency", clocks)

    def replay_vectors(self):
        """The vector count of the last ``replay`` command, or None."""
        count = None
        for command, args, _ in self.commands:
            if command == "replay":
                count = args[0]
        return count

    def reg(self, address, value, mask=0xFFFFFFFF, comment=None):
        """Read a register and compare it under a mask."""
        return self.add("read", address, value, mask, comment=comment)

    def end(self):
        return self.add("end")

    def text(self):
        lines = ["# " + line for line in self.header]
        for command, args, comment in self.commands:
            if command == "sink":
                fields = [str(a) for a in args]
            elif command == "enable":
                fields = [str(a) for a in args]
            else:
                kinds = COMMANDS[command]
                fields = []
                for kind, value in zip(kinds, args):
                    if kind == "h":
                        fields.append("%x" % (int(value) & 0xFFFFFFFF))
                    elif kind == "d":
                        fields.append("%d" % int(value))
                    elif kind == "f":
                        fields.append("%.6f" % float(value))
                    else:
                        fields.append(str(value))
            line = " ".join([command] + fields)
            if comment:
                line += "  # " + comment
            lines.append(line)
        return "\n".join(lines) + "\n"

    @classmethod
    def parse(cls, text):
        scenario = cls()
        for number, raw in enumerate(text.splitlines(), 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            command, fields = words[0], words[1:]
            if command == "sink":
                scenario.add("sink", *[f if i == 0 else int(f) for i, f in enumerate(fields)])
                continue
            if command == "enable":
                if len(fields) > 1:
                    raise ValueError("scenario line %d: %s" % (number, raw))
                scenario.add("enable", *[int(f) for f in fields])
                continue
            if command not in COMMANDS or len(fields) != len(COMMANDS[command]):
                raise ValueError("scenario line %d cannot be parsed: %s" % (number, raw))
            args = []
            for kind, value in zip(COMMANDS[command], fields):
                args.append(int(value, 16) if kind == "h" else int(value) if kind == "d"
                            else float(value) if kind == "f" else value)
            scenario.add(command, *args)
        return scenario

    def timeline(self):
        """The commands with the vector position at which each takes effect.

        Returns a list of (segment, vector, command, args). ``segment`` counts enables
        from 0 (-1 before the first). ``vector`` is the count of the last ``wait`` since
        that enable, or -1 before any wait of the segment.
        """
        out = []
        segment = -1
        vector = -1
        for command, args, _ in self.commands:
            if command == "enable":
                segment += 1
                vector = -1
            elif command == "wait":
                if args[0] < vector:
                    raise ValueError("wait %d goes back from %d" % (args[0], vector))
                vector = args[0]
            out.append((segment, vector, command, args))
        return out

    def descriptors(self):
        """(segment, vector, Descriptor) of every pushed descriptor in push order."""
        return [(seg, vec, Descriptor.from_words(args)) for seg, vec, command, args in self.timeline()
                if command == "desc"]


@dataclass
class FrontSetup:
    """Front-end settings of one enable segment, extracted from a scenario."""

    n_fft: int
    n_rb: int
    f0_phase: int
    ssb_center: int
    ingress_initial: IngressConfig
    ingress_changes: list
    fram: FramConfig
    start_line: int
    end_vector: int = None


def front_setup(scenario, margin=64):
    """FrontSetup per enable segment of a scenario.

    Register writes before an enable configure its segment. An ``ingress`` write at
    vector V takes effect from the first block of 1,024 vectors that starts after V, and
    must lie ``margin`` vectors from every block boundary. A ``soft_reset`` ends its
    segment at the last waited vector, the number of vectors known to be sent. The other
    ports may run one sample more than a hold ahead, depending on the pace phase, and
    samples beyond 16 ahead are discarded, so holds longer than 15 vectors are refused.
    """
    carrier = None
    ingress = IngressConfig()
    timing = (0, 0)
    abs_slot = 0
    segments = []
    current = None
    next_line = 0
    for segment, vector, command, args in scenario.timeline():
        if command == "carrier":
            if args[1] != 30 or args[3] != N_ANT:
                raise ValueError("carrier of %d kHz and %d antennas" % (args[1], args[3]))
            carrier = (FFT_SIZES.index(args[0]), args[2], f0_phase_word(args[4], args[0]),
                       args[5])
        elif command == "ingress":
            config = IngressConfig(dc_enable=args[0], gain=args[1], nco_freq=args[2])
            if current is None:
                ingress = config
            else:
                if vector < 0:
                    raise ValueError("ingress write right after enable races vector 0, wait first")
                block = -(-(vector + 1) // 1024)
                if block * 1024 - vector < margin or vector - (block - 1) * 1024 < margin:
                    raise ValueError("ingress write at vector %d is within %d of a block boundary"
                                     % (vector, margin))
                current.ingress_changes.append((block, config))
            ingress = config
        elif command == "timing":
            timing = tuple(args)
        elif command == "abs_slot":
            abs_slot = args[0]
            if current is not None:
                current.fram.abs_slot_writes.append((max(vector, 0), args[0]))
        elif command == "slip":
            if current is None:
                raise ValueError("slip before enable")
            current.fram.slips.append((max(vector, 0), args[0]))
        elif command == "hold":
            if args[1] > 15:
                raise ValueError("hold of %d vectors may discard vectors" % args[1])
        elif command == "enable":
            if carrier is None:
                raise ValueError("enable before carrier")
            n_fft = FFT_SIZES[carrier[0]]
            start = args[0] if args else next_line
            if segments and not args and segments[-1].end_vector is not None:
                raise ValueError("enable after a soft reset must name its line")
            current = FrontSetup(n_fft=n_fft, n_rb=carrier[1], f0_phase=carrier[2],
                                 ssb_center=carrier[3], ingress_initial=ingress, ingress_changes=[],
                                 fram=FramConfig(n_fft=n_fft, grid_offset=timing[0], backoff=timing[1],
                                                 f0_phase=carrier[2],
                                                 abs_slot_writes=[(-1, abs_slot)], margin=margin),
                                 start_line=start)
            segments.append(current)
        elif command in ("soft_reset", "hard_reset"):
            if current is not None:
                current.end_vector = max(vector, 0)
                next_line = current.start_line + current.end_vector
            current = None
    return segments


def read_antenna(path):
    """(re, im) int64 arrays of shape (4, n) from antenna.hex."""
    words = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].split()
            if not line:
                continue
            if len(line) != N_ANT:
                raise ValueError("bad antenna line: %s" % line)
            words.append([int(w, 16) for w in line])
    words = np.array(words, dtype=np.int64).T
    return split_word(words)


def write_antenna(path, re, im):
    """Write antenna.hex from int arrays (4, n), one four-antenna vector per line."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    for part in (re, im):
        if part.size and (part.min() < -32768 or part.max() > 32767):
            raise ValueError("sample out of 16-bit range")
    words = ((im & 0xFFFF) << 16) | (re & 0xFFFF)
    with open(path, "w") as handle:
        for lo in range(0, words.shape[1], 65536):
            text = np.char.mod("%08x", words[:, lo:lo + 65536].T)
            handle.write("".join(" ".join(row) + "\n" for row in text))


@dataclass
class Case:
    """Everything a case directory holds. Expected files are lists of lines."""

    scenario: Scenario
    re: np.ndarray
    im: np.ndarray
    expect_llr: list = None
    expect_records: list = None
    expect_fft_reb: list = None
    expect_chest_mmse: list = None
    expect_wset: list = None
    expect_llr_classes: list = None


def write_case(directory, case, progress=print):
    """Write a case directory in the format of the verification page."""
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, "scenario.txt"), "w") as handle:
        handle.write(case.scenario.text())
    progress("case: wrote scenario.txt (%d commands)" % len(case.scenario.commands))
    write_antenna(os.path.join(directory, "antenna.hex"), case.re, case.im)
    progress("case: wrote antenna.hex (%d vectors)" % case.re.shape[1])
    for name in ("llr", "records", "fft_reb", "chest_mmse", "wset", "llr_classes"):
        lines = getattr(case, "expect_" + name)
        path = os.path.join(directory, "expect_%s.txt" % name)
        if lines is None:
            if name in ("llr", "records"):
                raise ValueError("a case needs expect_%s.txt" % name)
            if os.path.exists(path):
                os.remove(path)
            continue
        with open(path, "w") as handle:
            for line in lines:
                handle.write(line + "\n")
        progress("case: wrote expect_%s.txt (%d lines)" % (name, len(lines)))


def replayed(scenario, re, im):
    """The sample stream that a ``replay`` command sends, antenna.hex repeated cyclically."""
    count = scenario.replay_vectors()
    if count is None:
        return re, im
    index = np.arange(count) % re.shape[1]
    return re[:, index], im[:, index]


def load_case(directory):
    """(Scenario, re, im) of a case directory, with the stream as a replay sends it."""
    with open(os.path.join(directory, "scenario.txt")) as handle:
        scenario = Scenario.parse(handle.read())
    re, im = read_antenna(os.path.join(directory, "antenna.hex"))
    re, im = replayed(scenario, re, im)
    return scenario, re, im
