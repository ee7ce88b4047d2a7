# Stream beats of the ports
from dataclasses import dataclass

import numpy as np

CH_BEATS = 33
RE_BEATS = 4
RE_PER_PRB = 144

# input tuser
SOP = 1 << 0
SOJ = 1 << 1
PRB_SHIFT = 2
TAG_SHIFT = 11

# output tuser
OUT_FIRST_RE = 0
OUT_ERASED = 1
OUT_TIGHTENED = 2
OUT_WATCHDOG = 3
OUT_CLIPPED = 4
OUT_RANK_DEF = 5
OUT_CAPPED = 6
OUT_RECOMPUTED = 7
OUT_PRB_ERASED = 8
OUT_FIRST_PRB = 9
OUT_FIRST_JOB = 10
OUT_LAST_JOB = 11
OUT_ABORTED = 12
OUT_PRB_SHIFT = 13
OUT_TAG_SHIFT = 22


@dataclass
class Beat:
    tdata: int
    tuser: int = 0
    tlast: int = 0
    tkeep: int = 0


def in_tuser(prb, sop=True, soj=False, tag=0):
    return (SOP if sop else 0) | (SOJ if soj else 0) | ((prb & 0x1FF) << PRB_SHIFT) | \
        ((tag & 0xFF) << TAG_SHIFT)


def pack16(values):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & 0xFFFF) << (16 * index)
    return word


def unpack16(word, count=4):
    values = []
    for index in range(count):
        field = (word >> (16 * index)) & 0xFFFF
        values.append(field - 0x10000 if field & 0x8000 else field)
    return values


def channel_beats(H, nvar, prb, soj=False, tag=0):
    # H (8, 8, 2) s16.12, every column carried
    H = np.asarray(H, dtype=np.int64)
    beats = []
    for b in range(32):
        a = b // 4
        l0 = 2 * (b % 4)
        word = pack16([H[a, l0, 0], H[a, l0, 1], H[a, l0 + 1, 0], H[a, l0 + 1, 1]])
        beats.append(Beat(word, in_tuser(prb, soj=soj, tag=tag) if b == 0 else 0, 0))
    beats.append(Beat(int(nvar) & 0xFFFF, 0, 1))
    return beats


def re_beats(y, prb, soj=False, tag=0):
    # y (144, 8, 2) s16.12
    y = np.asarray(y, dtype=np.int64)
    beats = []
    for re in range(y.shape[0]):
        for b in range(RE_BEATS):
            word = pack16([y[re, 2 * b, 0], y[re, 2 * b, 1], y[re, 2 * b + 1, 0], y[re, 2 * b + 1, 1]])
            first = re == 0 and b == 0
            last = re == y.shape[0] - 1 and b == RE_BEATS - 1
            beats.append(Beat(word, in_tuser(prb, soj=soj, tag=tag) if first else 0, int(last)))
    return beats


def decode_channel(beats):
    H = np.zeros((8, 8, 2), dtype=np.int64)
    for b in range(32):
        a = b // 4
        l0 = 2 * (b % 4)
        values = unpack16(beats[b].tdata)
        H[a, l0] = values[0:2]
        H[a, l0 + 1] = values[2:4]
    return H, beats[32].tdata & 0xFFFF


def decode_re(beats):
    y = np.zeros((len(beats) // RE_BEATS, 8, 2), dtype=np.int64)
    for index, beat in enumerate(beats):
        re, b = divmod(index, RE_BEATS)
        values = unpack16(beat.tdata)
        y[re, 2 * b] = values[0:2]
        y[re, 2 * b + 1] = values[2:4]
    return y


@dataclass
class OutRe:
    llr: list
    byte_count: int
    prb: int
    tag: int
    erased: bool = False
    tightened: bool = False
    watchdog: bool = False
    clipped: bool = False
    rank_def: bool = False
    capped: bool = False
    recomputed: bool = False
    prb_erased: bool = False
    first_of_prb: bool = False
    first_of_job: bool = False
    last_of_job: bool = False
    last_of_prb: bool = False
    aborted: bool = False
    clip_count: int = 0

    @property
    def beats(self):
        return (self.byte_count + 15) // 16


def out_beats(re):
    beats = []
    count = re.beats
    flags = (int(re.erased) << OUT_ERASED) | (int(re.tightened) << OUT_TIGHTENED) | \
        (int(re.watchdog) << OUT_WATCHDOG) | (int(re.clipped) << OUT_CLIPPED) | \
        (int(re.rank_def) << OUT_RANK_DEF) | (int(re.capped) << OUT_CAPPED) | \
        (int(re.recomputed) << OUT_RECOMPUTED) | (int(re.prb_erased) << OUT_PRB_ERASED) | \
        (int(re.aborted) << OUT_ABORTED) | ((re.prb & 0x1FF) << OUT_PRB_SHIFT) | \
        ((re.tag & 0xFF) << OUT_TAG_SHIFT)
    for beat in range(count):
        data = 0
        for n in range(16):
            index = 16 * beat + n
            if index < re.byte_count:
                data |= (int(re.llr[index]) & 0xFF) << (8 * n)
        valid = min(16, re.byte_count - 16 * beat)
        tuser = flags | (int(beat == 0) << OUT_FIRST_RE)
        tuser |= int(beat == 0 and re.first_of_prb) << OUT_FIRST_PRB
        tuser |= int(beat == 0 and re.first_of_job) << OUT_FIRST_JOB
        tuser |= int(beat == count - 1 and re.last_of_job) << OUT_LAST_JOB
        tlast = int(beat == count - 1 and re.last_of_prb)
        beats.append(Beat(data, tuser, tlast, (1 << valid) - 1))
    return beats


def parse_out(beats, byte_count_of):
    # group beats into REs, byte_count_of(tag) gives each job's bytes per RE
    res = []
    index = 0
    while index < len(beats):
        first = beats[index]
        tag = (first.tuser >> OUT_TAG_SHIFT) & 0xFF
        byte_count = byte_count_of(tag)
        count = (byte_count + 15) // 16
        group = beats[index:index + count]
        llr = []
        for beat in group:
            for n in range(16):
                value = (beat.tdata >> (8 * n)) & 0xFF
                llr.append(value - 256 if value & 0x80 else value)
        tuser = first.tuser
        last = group[-1]
        res.append(OutRe(
            llr=llr[:byte_count] + [0] * (64 - byte_count), byte_count=byte_count,
            prb=(tuser >> OUT_PRB_SHIFT) & 0x1FF, tag=tag,
            erased=bool(tuser >> OUT_ERASED & 1), tightened=bool(tuser >> OUT_TIGHTENED & 1),
            watchdog=bool(tuser >> OUT_WATCHDOG & 1), clipped=bool(tuser >> OUT_CLIPPED & 1),
            rank_def=bool(tuser >> OUT_RANK_DEF & 1), capped=bool(tuser >> OUT_CAPPED & 1),
            recomputed=bool(tuser >> OUT_RECOMPUTED & 1), prb_erased=bool(tuser >> OUT_PRB_ERASED & 1),
            first_of_prb=bool(tuser >> OUT_FIRST_PRB & 1), first_of_job=bool(tuser >> OUT_FIRST_JOB & 1),
            last_of_job=bool(last.tuser >> OUT_LAST_JOB & 1), last_of_prb=bool(last.tlast),
            aborted=bool(tuser >> OUT_ABORTED & 1)))
        index += count
    return res
