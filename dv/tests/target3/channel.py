"""Correlated tapped-delay-line channels and job files for the fixed-point loss"""

import struct

import numpy as np

LAYERS = 4
ANTENNAS = 8
GRANULARITY = 2

SUBCARRIER_SPACING = 15e3
FFT_SIZE = 2048
SAMPLE_RATE = SUBCARRIER_SPACING * FFT_SIZE

RX_CORRELATION = 0.5
TX_CORRELATION = 0.3

# Pedestrian A, Vehicular A and Pedestrian B of Recommendation ITU-R M.1225,
# Annex 2, as delay in ns and relative power in dB
PROFILES = {
    "low": ("Pedestrian A", [0, 110, 190, 410], [0.0, -9.7, -19.2, -22.8]),
    "medium": ("Vehicular A", [0, 310, 710, 1090, 1730, 2510], [0.0, -1.0, -9.0, -10.0, -15.0, -20.0]),
    "high": ("Pedestrian B", [0, 200, 800, 1200, 2300, 3700], [0.0, -0.9, -4.9, -8.0, -7.8, -23.9]),
}

MOD_CODES = {64: 2, 256: 3}
KBEST_CODES = {4: 0, 8: 1, 16: 2}

RE_BASE = 0x00100000
CH_BASE = 0x10000000
LLR_SCALE = 0x10
LLR_CLIP = 127


def exponential_root(size, rho):
    """Hermitian square root of the exponential correlation matrix"""
    index = np.arange(size)
    matrix = rho ** np.abs(index[:, None] - index[None, :])
    values, vectors = np.linalg.eigh(matrix)
    return (vectors * np.sqrt(np.clip(values, 0.0, None))) @ vectors.T


def frequency_response(profile, subcarriers, drops, rng):
    """Kronecker-correlated channel per drop and subcarrier, shape (drops, M, R, L)"""
    _, delays_ns, powers_db = PROFILES[profile]
    powers = 10.0 ** (np.array(powers_db) / 10.0)
    powers /= powers.sum()
    tap_samples = np.round(np.array(delays_ns) * 1e-9 * SAMPLE_RATE)
    rx_root = exponential_root(ANTENNAS, RX_CORRELATION)
    tx_root = exponential_root(LAYERS, TX_CORRELATION)

    # draw correlated Rayleigh taps
    shape = (drops, len(powers), ANTENNAS, LAYERS)
    white = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2.0)
    taps = rx_root @ white @ tx_root * np.sqrt(powers)[None, :, None, None]

    # sum taps at each subcarrier, allocation centred on DC
    k = np.arange(subcarriers) - subcarriers // 2
    phase = np.exp(-2j * np.pi * np.outer(k, tap_samples) / FFT_SIZE)
    return np.einsum("kt,dtrl->dkrl", phase, taps)


def qam_points(modulation, bits):
    """3GPP TS 38.211 5.1 mapping of bits (..., Qm) to unit-energy symbols"""
    qm = bits.shape[-1]
    half = qm // 2
    signs = 1 - 2 * bits.astype(np.int64)

    # nest from the innermost bit pair outward
    a_re = signs[..., qm - 2]
    a_im = signs[..., qm - 1]
    for i in range(half - 2, -1, -1):
        a_re = signs[..., 2 * i] * ((1 << (half - 1 - i)) - a_re)
        a_im = signs[..., 2 * i + 1] * ((1 << (half - 1 - i)) - a_im)
    scale = np.sqrt(3.0 / (2.0 * (modulation - 1)))
    return scale * (a_re + 1j * a_im)


def common_exponent(values):
    """smallest exponent that fits every component into 16 bits"""
    peak = max(np.max(np.abs(values.real)), np.max(np.abs(values.imag)), 1e-30)
    return int(np.ceil(np.log2(peak / 32767.0)))


def quantize(values, exponent):
    real = np.clip(np.floor(np.ldexp(values.real, -exponent) + 0.5), -32768, 32767)
    imag = np.clip(np.floor(np.ldexp(values.imag, -exponent) + 0.5), -32768, 32767)
    return real.astype(np.int16), imag.astype(np.int16)


def mantissa_exponent(value):
    """16-bit unsigned mantissa and signed exponent, mantissa in [2^15, 2^16)"""
    exponent = int(np.floor(np.log2(value))) - 15
    mantissa = int(np.floor(np.ldexp(value, -exponent) + 0.5))
    if mantissa > 0xFFFF:
        exponent += 1
        mantissa = int(np.floor(np.ldexp(value, -exponent) + 0.5))
    return mantissa, exponent


def interleave(real, imag):
    """I in the low and Q in the high half of each 32-bit antenna word"""
    words = np.stack([real, imag], axis=-1).astype("<i2")
    return words.tobytes()


class Drops:
    """Channels, bits and noise of one batch, reused at every SNR"""

    def __init__(self, profile, modulation, prb, symbols, seed, estimate="average", dfts=False):
        rng = np.random.default_rng(seed)
        subcarriers = 12 * prb
        qm = int(np.log2(modulation))
        self.modulation = modulation
        self.prb = prb
        self.symbols = symbols
        self.dfts = dfts
        self.channel = frequency_response(profile, subcarriers, symbols, rng) / np.sqrt(LAYERS)
        self.bits = rng.integers(0, 2, size=(symbols, subcarriers, LAYERS, qm), dtype=np.uint8)
        shape = (symbols, subcarriers, ANTENNAS)
        self.noise = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2.0)

        # average the true channel over each group
        groups = self.channel.reshape(symbols, subcarriers // GRANULARITY, GRANULARITY, ANTENNAS, LAYERS)
        self.estimate = groups.mean(axis=2)

        # hold the first subcarrier's channel over the group for an exact estimate
        if estimate == "exact":
            self.estimate = self.channel[:, ::GRANULARITY]
            self.channel = np.repeat(self.estimate, GRANULARITY, axis=1)

    def job_file(self, path, snr_db, kbest, llr_scale=LLR_SCALE):
        symbols = self.symbols
        subcarriers = 12 * self.prb
        noise_variance = 10.0 ** (-snr_db / 10.0)
        record_bytes = 4 * ANTENNAS
        re_stride = (32 + subcarriers * record_bytes + 31) // 32 * 32
        ch_stride = (subcarriers // GRANULARITY * LAYERS * record_bytes + 31) // 32 * 32

        # form received samples at unit power per antenna
        symbols_tx = qam_points(self.modulation, self.bits)

        # spread DFT-spread symbols over the allocation with a unitary DFT, so
        # that the detector's inverse transform of sign +j returns them in time order
        if self.dfts:
            symbols_tx = np.fft.fft(symbols_tx, axis=1) / np.sqrt(subcarriers)
        received = np.einsum("skrl,skl->skr", self.channel, symbols_tx)
        received += np.sqrt(noise_variance) * self.noise

        # write symbol blocks with header and common exponents
        noise_mant, noise_exp = mantissa_exponent(noise_variance)
        re_bytes = bytearray()
        ch_bytes = bytearray()
        for s in range(symbols):
            re_exp = common_exponent(received[s])
            ch_exp = common_exponent(self.estimate[s])
            header = struct.pack("<bbHb", re_exp, ch_exp, noise_mant, noise_exp).ljust(32, b"\0")
            block = header + interleave(*quantize(received[s], re_exp))
            re_bytes += block.ljust(re_stride, b"\0")

            # store channel groups layer by layer
            columns = np.transpose(self.estimate[s], (0, 2, 1))
            ch_bytes += interleave(*quantize(columns, ch_exp)).ljust(ch_stride, b"\0")

        # set the floor to 1e-3 of the mean received power per antenna
        floor_mant, floor_exp = mantissa_exponent(1e-3 * (1.0 + noise_variance))

        # set the mode, SEED, G = 2 and one codeword
        word0 = (
            int(self.dfts)
            | (1 << 2)
            | (LAYERS << 8)
            | (KBEST_CODES[kbest] << 12)
            | (0 << 14)
            | (MOD_CODES[self.modulation] << 16)
            | (llr_scale << 24)
        )
        word1 = self.prb | (symbols << 12)
        descriptor = [word0, word1, RE_BASE, re_stride, CH_BASE, ch_stride, 0x20000000, 0x30000000]
        # write the file in the layout that fxp_loss.cpp reads
        bits = self.bits.reshape(-1)
        with open(path, "wb") as out:
            out.write(b"ALY3")
            out.write(struct.pack("<8I", *descriptor))
            out.write(struct.pack("<IiI", floor_mant, floor_exp, LLR_CLIP))
            out.write(struct.pack("<5I", RE_BASE, len(re_bytes), CH_BASE, len(ch_bytes), bits.size))
            out.write(bytes(re_bytes))
            out.write(bytes(ch_bytes))
            out.write(bits.tobytes())
