# =============================================================================
# fixed_signal.py : bit-accurate signal path over block streams
# =============================================================================
"""Stream functions of mk_ogcorr, mk_gsi_stage and mk_bweq.

Every function maps a whole stream of blocks, indexed by the cycle in which
the block was aligned at mk_ingest, to the stream at the unit's output. Block
arrays have shape (blocks, 16). Blocks before the start of the stream are
invalid, as they are after a reset.
"""

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from . import coeff_table as tables

# -----------------------------------------------------------------------------
# Shared constants (rtl/mk_defs.vh)
# -----------------------------------------------------------------------------
LANES = 16
ADC_W = 12
X_W = 18
OUT_W = 16
PAR_W = 24
PAR_FRAC = 22
G_W = 20
G_FRAC = 18
O_W = 30
HINV_W = 20
HINV_FRAC = 18
HP1_W = 20
HP2_W = 17
HP3_W = 14
HP_FRAC = 22
COEF_FRAC = 20
VDF_HALF = 16
LPF_HALF = 51
EQ_FIRST = tables.BWEQ_E_FIRST
EQ_LAST = tables.BWEQ_E_LAST
PHASE_W = 32
ALPHA_LIMIT = 1048576
BETA_LIMIT = 1048576
PHI_LIMIT = 419430

TAG_VALID = 0
TAG_BANK = 1
TAG_MODEL = 2
TAG_FORM = 3
TAG_ITER_LSB = 4
TAG_WINV = 7
TAG_EVT_LSB = 8
TAG_RES_LSB = 12
TAG_CLIP_LSB = 28
TAG_W = 44

TUSER_RECON_LSB = 0
TUSER_CLIP_LSB = 16
TUSER_OVERFLOW = 32
TUSER_WINV = 33
TUSER_EVT_LSB = 34

LAT_INGEST = 2
LAT_OGCORR = 2
LAT_STAGE = 16
NUM_STAGES = 6
LAT_BWEQ = 6
LAT_AXIS = 1
LAT_TOTAL = LAT_INGEST + LAT_OGCORR + NUM_STAGES * LAT_STAGE + LAT_BWEQ + LAT_AXIS
GUARD_EVT_LAT = LAT_OGCORR + LAT_STAGE
BANK_HOLDOFF = 128
FIFO_DEPTH = 64

# Window reach of one stage in blocks, from the aGSI term back and the
# high-pass window of the last VDF tap ahead
STAGE_BACK_BLOCKS = 8
STAGE_AHEAD_BLOCKS = 5


# -----------------------------------------------------------------------------
# Arithmetic operators
# -----------------------------------------------------------------------------
def rnd(value, shift):
    """Round half up and shift right arithmetically."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    """Clamp to a signed width, returning the value and the clamp mask."""
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if isinstance(value, np.ndarray):
        clamped = np.clip(value, low, high)
        return clamped, clamped != value
    clamped = min(max(value, low), high)
    return clamped, clamped != value


def sat_value(value, width):
    return sat(value, width)[0]


def signed(value, width):
    """Read an unsigned bit field as two's complement."""
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def idx(phase):
    """Cosine table index of a 32-bit phase."""
    return ((phase + (1 << 19)) >> 20) % 4096


def cos_t(index):
    quarter = (index >> 10) & 3
    remainder = index & 1023
    table = tables.COS_QUARTER
    if quarter == 0:
        return table[remainder]
    if quarter == 1:
        return -table[1024 - remainder]
    if quarter == 2:
        return -table[remainder]
    return table[1024 - remainder]


def sin_t(index):
    return cos_t((index - 1024) % 4096)


# -----------------------------------------------------------------------------
# Filter tables as tap arrays indexed by d + half
# -----------------------------------------------------------------------------
def _taps(name):
    return np.array(getattr(tables, name), dtype=np.int64)


VDF = {
    0: [_taps("VDF_T_C1"), _taps("VDF_T_C2"), _taps("VDF_T_C3")],
    1: [_taps("VDF_B_C1"), _taps("VDF_B_C2"), _taps("VDF_B_C3")],
}
LPF_Q = _taps("LPF_Q")

# The equalizer spans d = EQ_FIRST..EQ_LAST and is padded here to a centred
# table of half-length EQ_PAD_HALF.
EQ_PAD_HALF = max(-EQ_FIRST, EQ_LAST)
BWEQ_E = np.zeros(2 * EQ_PAD_HALF + 1, np.int64)
BWEQ_E[EQ_FIRST + EQ_PAD_HALF:EQ_LAST + EQ_PAD_HALF + 1] = _taps("BWEQ_E")

# Blocks the equalizer window reaches behind and ahead of its own
EQ_BACK_BLOCKS = -(-EQ_LAST // LANES)
EQ_AHEAD_BLOCKS = -(EQ_FIRST // LANES)


def _window_sum(stream, taps, half, positions, skip_centre):
    """sum_d taps[d] * stream[n - d] at the given positions, exactly."""
    padded = np.concatenate([np.zeros(half, np.int64), stream, np.zeros(half, np.int64)])
    windows = sliding_window_view(padded, 2 * half + 1)[positions]

    # Column j of a window holds stream[n - half + j], so tap d = half - j.
    weights = taps[::-1].copy()
    if skip_centre:
        weights[half] = 0
    return windows @ weights


# -----------------------------------------------------------------------------
# mk_ogcorr
# -----------------------------------------------------------------------------
def ogcorr(codes, valid, reserved, gain, offset):
    """x = sat18((c * g + o) >>> 13), zero on reserved lanes and invalid blocks."""
    product = codes.astype(np.int64) * gain + offset
    x, clipped = sat(product >> 13, X_W)
    keep = valid[:, None] & ~reserved
    x = np.where(keep, x, 0)
    clipped &= keep
    return x, clipped


# -----------------------------------------------------------------------------
# mk_gsi_stage
# -----------------------------------------------------------------------------
def block_window_any(flags, back, ahead):
    """True for block b when any of blocks b-back .. b+ahead has the flag.

    Blocks outside the stream count as flagged, because they are invalid.
    """
    count = flags.shape[0]
    padded = np.concatenate([np.ones(back, bool), flags, np.ones(ahead, bool)])
    windows = sliding_window_view(padded, back + ahead + 1)
    return windows.any(axis=1)[:count]


def gsi_stage(stage, x, y, valid, reserved, form, iterations, model, bank):
    """One block-parallel iteration.

    bank holds per-block arrays hinv, hp1, hp2, hp3 of shape (blocks, 16),
    taken from the bank named in each block's tag. Returns x', y', the clip
    bits set by this stage and the window-invalid bits set by this stage.
    """
    blocks = x.shape[0]
    active = valid & (np.minimum(iterations, 6) >= stage)

    stream = np.where(valid[:, None], x, 0).reshape(-1).astype(np.int64)
    res_flat = (reserved & valid[:, None]).reshape(-1)
    res_pos = np.flatnonzero(res_flat)
    form_flat = np.repeat(form.astype(bool), LANES)
    model_flat = np.repeat(model.astype(np.int64), LANES)

    # Pass 1, high-pass rows
    raw = _window_sum(stream, LPF_Q, LPF_HALF, res_pos, True)
    rg_pos, rg_clip = sat(rnd(raw, COEF_FRAC), X_W)

    diff = np.zeros(stream.shape[0], np.int64)
    diff[res_pos] = rg_pos - stream[res_pos]
    causal = LPF_Q.copy()
    causal[: LPF_HALF + 1] = 0
    prefilter = _window_sum(diff, causal, LPF_HALF, res_pos, True)
    ra_pos, ra_clip = sat(rnd(rg_pos * (1 << COEF_FRAC) + prefilter, COEF_FRAC), X_W)

    agsi = form_flat[res_pos]
    r_pos = np.where(agsi, ra_pos, rg_pos)
    r_clip = np.where(agsi, ra_clip, rg_clip)

    # Pass 2, VDF rows
    rebuilt = stream.copy()
    rebuilt[res_pos] = r_pos
    obs_pos = np.flatnonzero(~res_flat & np.repeat(active, LANES))
    terms = []
    for order in range(3):
        value = np.zeros(obs_pos.shape[0], np.int64)
        for model_value in (0, 1):
            pick = model_flat[obs_pos] == model_value
            if pick.any():
                sums = _window_sum(rebuilt, VDF[model_value][order], VDF_HALF, obs_pos[pick], True)
                value[pick] = sat_value(rnd(sums, COEF_FRAC), 20)
        terms.append(value)

    y_flat = np.where(valid[:, None], y, 0).reshape(-1).astype(np.int64)
    hinv = bank["hinv"].reshape(-1)[obs_pos]
    hp = [bank[name].reshape(-1)[obs_pos] for name in ("hp1", "hp2", "hp3")]
    total = hinv * y_flat[obs_pos] * 16 - hp[0] * terms[0] - hp[1] * terms[1] - hp[2] * terms[2]
    obs_value, obs_clip = sat(rnd(total, HP_FRAC), X_W)

    # Outputs
    new_flat = stream.copy()
    clip_flat = np.zeros(stream.shape[0], bool)
    new_flat[obs_pos] = obs_value
    clip_flat[obs_pos] = obs_clip
    new_flat[res_pos] = r_pos
    clip_flat[res_pos] = r_clip

    active_lanes = np.repeat(active, LANES)
    out_flat = np.where(active_lanes, new_flat, stream)
    clip_flat &= active_lanes
    x_out = out_flat.reshape(blocks, LANES)
    y_out = np.where(valid[:, None], y, 0)
    clip = clip_flat.reshape(blocks, LANES)
    winv = active & block_window_any(~valid, STAGE_BACK_BLOCKS, STAGE_AHEAD_BLOCKS)
    return x_out, y_out, clip, winv


# -----------------------------------------------------------------------------
# mk_bweq
# -----------------------------------------------------------------------------
def bweq(x, valid, model):
    """Equalizer in the bandwidth model, rounding to the output word."""
    blocks = x.shape[0]
    stream = np.where(valid[:, None], x, 0).reshape(-1).astype(np.int64)
    band = np.repeat(model.astype(bool), LANES)

    value = rnd(stream, 1)
    band_pos = np.flatnonzero(band)
    if band_pos.size:
        value[band_pos] = rnd(_window_sum(stream, BWEQ_E, EQ_PAD_HALF, band_pos, False), 21)
    out, clip = sat(value, OUT_W)

    out = np.where(valid[:, None], out.reshape(blocks, LANES), 0)
    clip = clip.reshape(blocks, LANES) & valid[:, None]
    winv = valid & model.astype(bool) & block_window_any(~valid, EQ_BACK_BLOCKS, EQ_AHEAD_BLOCKS)
    return out, clip, winv


# -----------------------------------------------------------------------------
# Whole signal path
# -----------------------------------------------------------------------------
def signal_path(codes, tags, bank, guard_events=None):
    """Run mk_ogcorr, six stages and mk_bweq over a stream of aligned blocks.

    tags holds per-block arrays valid, reserved (blocks, 16), ovr (blocks, 16),
    form, iterations, model. bank holds per-block arrays g, o, hinv, hp1, hp2,
    hp3. Returns the output samples, reconstructed, clipped, window-invalid and
    event flags of every block.
    """
    valid = tags["valid"].astype(bool)
    reserved = tags["reserved"].astype(bool)
    form = tags["form"]
    iterations = tags["iterations"]
    model = tags["model"]

    x, clip = ogcorr(codes, valid, reserved, bank["g"], bank["o"])
    clip = clip | (tags["ovr"].astype(bool) & valid[:, None])
    winv = np.zeros(valid.shape[0], bool)
    y = x
    for stage in range(1, NUM_STAGES + 1):
        x, y, stage_clip, stage_winv = gsi_stage(
            stage, x, y, valid, reserved, form, iterations, model, bank)
        clip |= stage_clip
        winv |= stage_winv
    out, out_clip, out_winv = bweq(x, valid, model)
    clip |= out_clip
    winv |= out_winv

    events = np.zeros(valid.shape[0], np.int64) if guard_events is None else guard_events
    return {
        "out": out,
        "reserved": reserved & valid[:, None],
        "clip": clip & valid[:, None],
        "winv": winv & valid,
        "events": np.where(valid, events, 0),
        "stage6": x,
    }
