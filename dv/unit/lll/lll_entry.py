"""Packing of tdm_qr_state_t and of the state entry words, after tdm_pkg."""

import numpy as np

MAX_LAYERS = 8
NUM_ANT = 8
VAL_W = 18
STATE_WORDS = 384
HDR_WORDS = 8
SWORD_W = 36

SA_HDR = 0
SA_QH = 16
SA_S = 80
SA_QHRED = 88
SA_SRED = 152
SA_R = 160
SA_RRED = 224
SA_T = 288
SA_RCP_RED = 352
SA_REG = 360

# Width of tdm_state_hdr_t, and the recompute cap of tdm_lll
HDR_BITS = 159
RECOMPUTE_SWAP_CAP = 16


class Packer:
    """Builds a packed vector MSB first."""

    def __init__(self):
        self.value = 0
        self.width = 0

    def put(self, value, width):
        self.value = (self.value << width) | (int(value) & ((1 << width) - 1))
        self.width += width


def put_cval(packer, pair, width=VAL_W):
    packer.put(pair[1], width)
    packer.put(pair[0], width)


def pack_info(packer, job, prb, erased=0, rank_def=0, capped=0, recompute=0, recomputed=0,
              first_of_job=0, last_of_job=0, chan_entry=0):
    packer.put(job.seq, 4)
    packer.put(job.tag, 8)
    packer.put(job.first_prb, 9)
    packer.put(job.prb_count, 9)
    packer.put(job.layers, 4)
    for layer in range(MAX_LAYERS - 1, -1, -1):
        packer.put(job.mods[layer], 2)
    packer.put(job.delta, 7)
    packer.put(job.m, 4)
    packer.put(job.c, 8)
    packer.put(job.adaptive_en, 1)
    packer.put(job.lll_en, 1)
    packer.put(job.swap_cap, 8)
    packer.put(job.llr_scale, 8)
    packer.put(prb, 9)
    packer.put(chan_entry, 3)
    packer.put(first_of_job, 1)
    packer.put(last_of_job, 1)
    packer.put(recompute, 1)
    packer.put(erased, 1)
    packer.put(rank_def, 1)
    packer.put(capped, 1)
    packer.put(recomputed, 1)


def pack_qr_state(job, prb, state, recompute=0):
    packer = Packer()
    pack_info(packer, job, prb, erased=state.erased, rank_def=state.rank_def,
              recompute=recompute, recomputed=recompute)
    for k in range(MAX_LAYERS - 1, -1, -1):
        packer.put(state.perm[k], 3)
    for j in range(MAX_LAYERS - 1, -1, -1):
        for k in range(MAX_LAYERS - 1, -1, -1):
            put_cval(packer, state.R[j][k])
    for j in range(MAX_LAYERS - 1, -1, -1):
        packer.put(state.rcp[j][1], 7)
        packer.put(state.rcp[j][0], 16)
    for j in range(MAX_LAYERS - 1, -1, -1):
        for a in range(NUM_ANT - 1, -1, -1):
            put_cval(packer, state.Qh[j][a])
    for j in range(MAX_LAYERS - 1, -1, -1):
        put_cval(packer, state.s[j])
    for j in range(MAX_LAYERS - 1, -1, -1):
        packer.put(state.reg[j], 16)
    packer.put(state.gain[1], 6)
    packer.put(state.gain[0], 23)
    return packer.value


def cval_word(pair):
    return ((int(pair[1]) & 0x3FFFF) << 18) | (int(pair[0]) & 0x3FFFF)


def recompute_capped(job, reduced, recomputed):
    """The header bit above tdm_state_hdr_t: the recompute cap ended the loop below the job's cap."""
    return int(bool(recomputed) and bool(reduced.capped) and job.swap_cap > RECOMPUTE_SWAP_CAP)


def expected_words(job, prb, qr_state, reduced, recompute=0, recomputed=None):
    """The 384 words of a state entry, built from the model outputs."""
    if recomputed is None:
        recomputed = recompute
    words = [0] * STATE_WORDS
    capped = int(reduced.capped or reduced.overflow)
    header = Packer()
    pack_info(header, job, prb, erased=qr_state.erased, rank_def=qr_state.rank_def,
              capped=capped, recompute=recompute, recomputed=recomputed)
    for k in range(MAX_LAYERS - 1, -1, -1):
        header.put(qr_state.perm[k], 3)
    header.put(qr_state.gain[1], 6)
    header.put(qr_state.gain[0], 23)
    header.value |= recompute_capped(job, reduced, recomputed) << HDR_BITS
    for index in range(HDR_WORDS):
        words[SA_HDR + index] = (header.value >> (SWORD_W * index)) & ((1 << SWORD_W) - 1)
    if qr_state.erased:
        return words
    for j in range(MAX_LAYERS):
        for a in range(NUM_ANT):
            words[SA_QH + 8 * j + a] = cval_word(qr_state.Qh[j][a])
            words[SA_QHRED + 8 * j + a] = cval_word(reduced.Qh_red[j][a])
        for k in range(MAX_LAYERS):
            words[SA_R + 8 * j + k] = cval_word(qr_state.R[j][k])
            words[SA_RRED + 8 * j + k] = cval_word(reduced.R_red[j][k])
            t_entry = reduced.T[j][k]
            words[SA_T + 8 * j + k] = ((int(t_entry[1]) & 0xFF) << 8) | (int(t_entry[0]) & 0xFF)
        words[SA_S + j] = cval_word(qr_state.s[j])
        words[SA_SRED + j] = cval_word(reduced.s_red[j])
        mant, shift = reduced.rcp_red[j]
        words[SA_RCP_RED + j] = ((int(shift) & 0x7F) << 16) | (int(mant) & 0xFFFF)
        words[SA_REG + j] = int(qr_state.reg[j]) & 0xFFFF
    return words


def describe_word(address):
    regions = [(SA_HDR, "hdr"), (SA_QH, "Qh"), (SA_S, "s"), (SA_QHRED, "Qh_red"),
               (SA_SRED, "s_red"), (SA_R, "R"), (SA_RRED, "R_red"), (SA_T, "T"),
               (SA_RCP_RED, "rcp_red"), (SA_REG, "reg"), (368, "unused")]
    name = "hdr"
    base = 0
    for start, label in regions:
        if address >= start:
            name, base = label, start
    return f"{name}[{address - base}]"


def as_int_matrix(values):
    return np.asarray(values, dtype=np.int64)
