"""Float64 references: ideal fractional delay, Farrow design and accuracy figures."""

import numpy as np
from scipy import linalg

from . import farrow, lane
from .chip import Beat, ChipModel
from .tables import Bank

CENTRE = 3
COEF_SCALE = 1 << 16
COEF_BITS = 18


# ideal delay and beam

def fractional_delay(x, delay):
    """Delays the last axis of x by delay samples (circularly) with an FFT phase ramp."""
    x = np.asarray(x)
    length = x.shape[-1]
    frequency = np.fft.fftfreq(length)
    delay = np.asarray(delay, dtype=float)[..., None]
    ramp = np.exp(-2j * np.pi * frequency * delay)
    out = np.fft.ifft(np.fft.fft(x, axis=-1) * ramp, axis=-1)
    return out if np.iscomplexobj(x) else out.real


def delay_and_sum(signals, delays, weights=None, gains=None):
    """Ideal beam of antenna signals [antenna, sample] with per-antenna delays, weights and gains."""
    signals = np.asarray(signals, dtype=complex)
    count = signals.shape[0]
    weights = np.ones(count) if weights is None else np.asarray(weights)
    gains = np.ones(count) if gains is None else np.asarray(gains)
    delayed = fractional_delay(signals, delays)
    return ((weights * gains)[:, None] * delayed).sum(axis=0)


def farrow_float(coefs, x, mu):
    """Float Farrow output y[n] = sum_r mu^r sum_k c[r][k] x[n - k], circular in n."""
    coefs = np.asarray(coefs, dtype=float)
    x = np.asarray(x)
    taps = np.stack([np.roll(x, k, axis=-1) for k in range(coefs.shape[1])], axis=-1)
    branches = taps @ coefs.T
    mu = np.asarray(mu, dtype=float)
    out = branches[..., 3]
    for r in (2, 1, 0):
        out = branches[..., r] + mu * out
    return out


def farrow_response(coefs, omega, mu):
    coefs = np.asarray(coefs, dtype=float)
    phases = np.exp(-1j * np.outer(omega, np.arange(coefs.shape[1])))
    per_branch = phases @ coefs.T
    powers = np.asarray(mu)[:, None] ** np.arange(coefs.shape[0])[None, :]
    return per_branch @ powers.T


# design and quantization

def design_farrow_cubic(band, taps=farrow.TAPS, mu_points=33, omega_points=96):
    """Least-squares cubic Farrow set for a delay of 3 + mu, band as a fraction of Nyquist."""
    omega = np.linspace(0, band * np.pi, omega_points)
    mu = np.linspace(0, 1, mu_points)
    order = farrow.BRANCHES

    rows = []
    targets = []
    for m in mu:
        phases = np.exp(-1j * np.outer(omega, np.arange(taps)))
        block = np.concatenate([m ** r * phases for r in range(order)], axis=1)
        rows.append(block)
        targets.append(np.exp(-1j * omega * (CENTRE + m)))
    matrix = np.concatenate(rows)
    target = np.concatenate(targets)
    system = np.concatenate([matrix.real, matrix.imag])
    rhs = np.concatenate([target.real, target.imag])
    solution = linalg.lstsq(system, rhs)[0]
    return solution.reshape(order, taps)


def quantize_coefs(coefs):
    limit = (1 << (COEF_BITS - 1)) - 1
    return np.clip(np.round(np.asarray(coefs) * COEF_SCALE), -limit - 1, limit).astype(np.int64)


# fractional-delay error

# full scale and lane output of one input step, by input width
LIMITS = {8: (-128, 127), 4: (-8, 7)}
STEP_GAIN = {8: 128, 4: 2048}
RMS = {8: 32.0, 4: 2.5}


def quantize_samples(signal, width=8):
    low, high = LIMITS[width]
    return np.clip(np.round(signal.real), low, high) + 1j * np.clip(np.round(signal.imag), low, high)


def multitone(band, length=4096, rms=None, seed=1, width=8):
    """Complex test signal of equal tones on the FFT bins inside the band, in 8-bit or 4-bit samples."""
    rms = RMS[width] if rms is None else rms
    rng = np.random.default_rng(seed)
    edge = int(band / 2 * length)
    spectrum = np.zeros(length, dtype=complex)
    bins = np.r_[1:edge, -edge + 1:0]
    spectrum[bins] = np.exp(2j * np.pi * rng.random(bins.size))
    signal = np.fft.ifft(spectrum)
    signal *= rms / np.sqrt(np.mean(signal.real ** 2))
    return quantize_samples(signal, width)


def fixed_farrow(coefs_int, x, mu_int, width=8):
    """Lane arithmetic of one AP with unit weight, circular in n, in input steps."""
    x = np.asarray(x)
    taps = np.stack([np.roll(x, k) for k in range(8)], axis=-1)
    parts = []
    for component in (taps.real, taps.imag):
        component = component.astype(np.int64)
        if width == 4:
            parts.append(farrow.expand(farrow.narrow_array(coefs_int, component)[0]))
        else:
            parts.append(farrow.filter_array(coefs_int, component))
    v_i, v_q = parts
    y_i, y_q = lane.horner([v_i[:, r] for r in range(4)], [v_q[:, r] for r in range(4)], mu_int)
    z_i, z_q = lane.apply_weight(y_i, y_q, 1 << 16, 0)
    return (z_i + 1j * z_q) / STEP_GAIN[width]


def _band_error(output, ideal, band):
    length = ideal.size
    frequency = np.abs(np.fft.fftfreq(length))
    inside = frequency <= band / 2
    error = np.fft.fft(output - ideal)[inside]
    reference = np.fft.fft(ideal)[inside]
    return np.sum(np.abs(error) ** 2), np.sum(np.abs(reference) ** 2)


def fd_error_db(coefs_int, band, fixed, mu_steps=16, length=4096, seed=1, width=8):
    """In-band error power of the delayed multitone relative to its power, over a grid of mu.

    The ideal delay and the float64 Farrow act on the very samples the fixed point takes.
    """
    x = multitone(band, length, seed=seed, width=width)
    error_total = 0.0
    reference_total = 0.0
    for step in range(mu_steps):
        mu_int = (step * COEF_SCALE) // mu_steps + COEF_SCALE // (2 * mu_steps)
        ideal = fractional_delay(x, CENTRE + mu_int / COEF_SCALE)
        if fixed:
            output = fixed_farrow(coefs_int, x, mu_int, width)
        else:
            output = farrow_float(np.asarray(coefs_int) / COEF_SCALE, x, mu_int / COEF_SCALE)
        error, reference = _band_error(output, ideal, band)
        error_total += error
        reference_total += reference
    return 10 * np.log10(error_total / reference_total)


def response_error_db(coefs, band, points=64):
    """Mean squared deviation of the float response from the ideal delay over band and mu."""
    omega = np.linspace(0, band * np.pi, points)
    mu = (np.arange(points) + 0.5) / points
    response = farrow_response(coefs, omega, mu)
    ideal = np.exp(-1j * np.outer(omega, CENTRE + mu))
    return 10 * np.log10(np.mean(np.abs(response - ideal) ** 2))


# beam SNR

def _snr_db(output, reference):
    scale = np.vdot(reference, output) / np.vdot(reference, reference)
    noise = output - scale * reference
    return 10 * np.log10(np.abs(scale) ** 2 * np.vdot(reference, reference).real / np.vdot(noise, noise).real)


def beam_snr(coefs_int, band, antenna_snr_db=0.0, length=2048, seed=5, width=8):
    """Beam SNR of a noise-like point source through the chip model and in float64.

    Returns the SNR in dB of the fixed-point beam, of the float64 delay-and-sum that uses
    the same Farrow set, and of the ideal delay-and-sum. With 4-bit input the chip beams
    32 antennas, and beam 0 is the sum of slots 0 and 2.
    """
    rng = np.random.default_rng(seed)
    antennas = 32 if width == 4 else 16
    frequency = np.abs(np.fft.fftfreq(length))
    shape = (frequency <= band / 2).astype(float)
    source = np.fft.ifft(shape * (rng.standard_normal(length) + 1j * rng.standard_normal(length)))
    source /= np.sqrt(np.mean(np.abs(source) ** 2))

    # geometric delays and the lane delays that undo them
    geometric = rng.uniform(0, 6, antennas)
    lane_delay = 8.0 - geometric
    c0 = np.round(lane_delay * COEF_SCALE).astype(np.int64)
    lane_delay = c0 / COEF_SCALE

    noise_scale = 10 ** (-antenna_snr_db / 20)
    received = fractional_delay(np.tile(source, (antennas, 1)), geometric)
    received += noise_scale * (rng.standard_normal((antennas, length))
                               + 1j * rng.standard_normal((antennas, length))) / np.sqrt(2)
    amplitude = RMS[width] * 20.0 / 32.0 / np.sqrt(np.mean(np.abs(received) ** 2) / 2)
    samples = quantize_samples(received * amplitude, width)

    # fixed point, mode 0, beam 0 of slot 0 (and slot 2 with 4-bit input)
    chip = ChipModel(mode=0, coefs=coefs_int, width=width)
    t_start = chip.enable(0)
    bank = Bank(width=width, c0=np.repeat(c0[:, None], 32 if width == 8 else 16, axis=1))
    chip.arm_switch(0, t_start, bank)
    settle = 256
    end = t_start + settle + length
    beats = []
    for stamp in range(t_start, end):
        n = (stamp - t_start) % length
        data = np.zeros((2 * antennas, 2), dtype=np.int64)
        data[0::2, 0] = samples[:, n].real
        data[0::2, 1] = samples[:, n].imag
        beats.append(Beat(tb=stamp - 8, samples=data, ts=stamp, last=True))
    chip.add_beats(beats)
    chip.run(-(-end // 64) * 64)
    rows = np.concatenate([frame.rows for frame in chip.local_frames])
    window = np.arange(t_start + settle, end)
    beam_rows = rows[window - t_start, 0] + (rows[window - t_start, 4] if width == 4 else 0)
    fixed = beam_rows[:, 0] + 1j * beam_rows[:, 1]
    n_window = (window - t_start) % length

    # float64 with the same set: total delay 19 + k + mu on every antenna
    coefs = np.asarray(coefs_int) / COEF_SCALE
    beam = np.zeros(length, dtype=complex)
    for a in range(antennas):
        whole = int(np.floor(lane_delay[a]))
        mu = lane_delay[a] - whole
        filtered = farrow_float(coefs, samples[a], mu)
        beam += np.roll(filtered, 16 + whole)
    floating = beam[n_window]

    ideal_beam = delay_and_sum(samples, CENTRE + 16 + lane_delay)[n_window]
    reference = fractional_delay(source, 8.0 + CENTRE + 16)[n_window]
    return {
        "fixed": _snr_db(fixed, reference),
        "float": _snr_db(floating, reference),
        "ideal": _snr_db(ideal_beam, reference),
        "fixed_vs_float_error_db": 10 * np.log10(
            np.mean(np.abs(fixed / STEP_GAIN[width] - floating) ** 2) / np.mean(np.abs(floating) ** 2)),
    }
