import numpy as np

INPUTS = 32
BEAMS = 8
ROWS = 4
COLUMNS = 8
SPACING = 0.5  # wavelengths

WEIGHT_MAX = 2047
WEIGHT_SET_BYTES = 1032

# beam look directions as direction cosines (u, v)
LOOKS = [(u, v) for v in (-0.2, 0.2) for u in (-0.3, -0.1, 0.1, 0.3)]


def positions():
    # wavelengths, row-major over a 4 x 8 grid
    y, x = np.meshgrid(np.arange(ROWS), np.arange(COLUMNS), indexing="ij")
    return np.stack([x.ravel() * SPACING, y.ravel() * SPACING], axis=1)


def steering(u, v):
    xy = positions()
    return np.exp(2j * np.pi * (xy[:, 0] * u + xy[:, 1] * v))


def quiescent_weights(scale=WEIGHT_MAX):
    # conventional beams w_b = scale a(look_b), rounded to 12+12 bits, [beam][input]
    w = np.zeros((BEAMS, INPUTS), dtype=complex)
    for b, (u, v) in enumerate(LOOKS):
        w[b] = scale * steering(u, v)
    w = np.round(w.real) + 1j * np.round(w.imag)
    w.real = np.clip(w.real, -WEIGHT_MAX - 1, WEIGHT_MAX)
    w.imag = np.clip(w.imag, -WEIGHT_MAX - 1, WEIGHT_MAX)
    return w


def shift_for(scale, sample_rms=60.0):
    # puts a random full-band input near 2^12 rms at the output
    rms = scale * sample_rms * np.sqrt(INPUTS)
    return int(np.clip(np.round(np.log2(rms / 4096.0)), 0, 15))


def shift_word(shifts):
    word = 0
    for b, s in enumerate(shifts):
        word |= (int(s) & 0xF) << (4 * b)
    return word


def weight_set_bytes(w, shifts):
    # one channel's weight set as the DMA reads it from host memory
    words = np.zeros(BEAMS * INPUTS + 2, dtype=np.uint32)
    re = w.real.astype(np.int64) & 0xFFF
    im = w.imag.astype(np.int64) & 0xFFF
    words[: BEAMS * INPUTS] = (re | (im << 16)).ravel()
    words[BEAMS * INPUTS] = shift_word(shifts)
    data = words.astype("<u4").tobytes()
    assert len(data) == WEIGHT_SET_BYTES
    return data


def parse_weight_words(words):
    # 12+12 words as read back through a weight window, to complex [beam][input]
    words = np.asarray(words, dtype=np.int64).reshape(BEAMS, INPUTS)
    re = ((words & 0xFFF) ^ 0x800) - 0x800
    im = (((words >> 16) & 0xFFF) ^ 0x800) - 0x800
    return re + 1j * im


def unpack_shifts(word):
    return [(int(word) >> (4 * b)) & 0xF for b in range(BEAMS)]
