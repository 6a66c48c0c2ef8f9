"""Accuracy through the chain: beam SNR and fractional-delay error of the tail against float64."""

import numpy as np

from chain_env import CHIPS, SLACK, chain_test, check_sent_frames, first_stamp
from ngp_env import (FD_BAND, FD_LENGTH, SNR_BAND, SNR_LENGTH, check_stream, fd_error_of_rows, packet_rows, snr_db,
                     stream)
from ngp_model import reference
from ngp_model.chip import antennas_of
from ngp_model.tables import SHAPES, Bank

# The beam of three chips is about three times that of one, so the tail gain is a quarter of the single
# chip's, which keeps the output clear of saturation.
CHAIN_SCALE = 24 | 16 << 16
# With 4-bit input a chip beams twice the antennas at 1.25 times the level, so this gain puts the peaks
# near 110, as the 8-bit gain does. At a quarter of the single chip's 4-bit gain the output rounding
# alone took 0.14 dB off the beam SNR in the model.
CHAIN_SCALE_4BIT = 9 | 16 << 16
SNR_SCALES = {8: CHAIN_SCALE, 4: CHAIN_SCALE_4BIT}


def chain_point_source(coefs, chips=CHIPS, band=SNR_BAND, length=SNR_LENGTH, seed=5, width=8):
    """One noise-like source at every antenna of every chip, each chip with its own geometry and noise.

    Returns the samples and c0 of each chip, the float64 beam of the whole chain and the target.
    With 4-bit input each chip takes 32 antennas of 4-bit samples.
    """
    antennas = antennas_of(width)
    rng = np.random.default_rng(seed)
    frequency = np.abs(np.fft.fftfreq(length))
    shape = (frequency <= band / 2).astype(float)
    source = np.fft.ifft(shape * (rng.standard_normal(length) + 1j * rng.standard_normal(length)))
    source /= np.sqrt(np.mean(np.abs(source) ** 2))
    samples, offsets = [], []
    beam = np.zeros(length, dtype=complex)
    for _ in range(chips):
        geometric = rng.uniform(0, 6, antennas)
        c0 = np.round((8.0 - geometric) * 65536).astype(np.int64)
        lane_delay = c0 / 65536
        received = reference.fractional_delay(np.tile(source, (antennas, 1)), geometric)
        received += (rng.standard_normal((antennas, length))
                     + 1j * rng.standard_normal((antennas, length))) / np.sqrt(2)
        amplitude = reference.RMS[width] * 20.0 / 32.0 / np.sqrt(np.mean(np.abs(received) ** 2) / 2)
        quantized = reference.quantize_samples(received * amplitude, width)
        for a in range(antennas):
            whole = int(np.floor(lane_delay[a]))
            beam += np.roll(reference.farrow_float(np.asarray(coefs) / 65536, quantized[a], lane_delay[a] - whole),
                            16 + whole)
        samples.append(quantized)
        offsets.append(c0)
    target = reference.fractional_delay(source, 8.0 + 3 + 16)
    return samples, offsets, beam, target


async def beam_snr(bench, width=8):
    """Beam 0 of the chain for one point source, against the float64 delay-and-sum of the same samples."""
    rng = bench.rng
    coefs = reference.quantize_coefs(reference.design_farrow_cubic(SNR_BAND))
    samples, offsets, beam, target = chain_point_source(coefs, width=width)
    configs = [bench.config(index, mode=0, coefs=coefs, scales=np.full(64, SNR_SCALES[width]), width=width)
               for index in range(CHIPS)]
    beams = SHAPES[width][1]
    banks = [Bank(width=width, c0=np.repeat(c0[:, None], beams, axis=1)) for c0 in offsets]
    load = int(rng.integers(0, 1 << 40))
    runs = await bench.bring_up(configs, banks, load)

    origin = runs[0].t_start
    settle = 256
    aps = 2 * antennas_of(width)
    for chip, run, chip_samples in zip(bench.chips, runs, samples):
        stamps = np.arange(first_stamp(chip, 8, 1, run), origin + settle + SNR_LENGTH + SLACK)
        index = (stamps - origin) % SNR_LENGTH
        data = np.zeros((stamps.size, aps, 2), dtype=np.int64)
        data[:, 0::2, 0] = chip_samples.real[:, index].T
        data[:, 0::2, 1] = chip_samples.imag[:, index].T
        chip.send(stream(rng, stamps, 1, 8, data, None, (1, 64), width=width))

    window = np.arange(origin + settle, origin + settle + SNR_LENGTH)
    last = window[-1] // 64 * 64
    await bench.wait_frames(last)
    models = bench.models(runs, last + 64)
    sent, expected = bench.expectation(models)
    packets = bench.tail.packets
    bench.soft(check_stream, packets, expected, origin, last)
    check_sent_frames(bench, sent, origin, last)

    rows = packet_rows(packets)
    missing = [t for t in window if t not in rows]
    assert not missing, f"{len(missing)} output samples of the window missing, first at tick {missing[0]}"
    chain = np.array([rows[t][0] for t in window])
    wrapped = (window - origin) % SNR_LENGTH
    chain_db = snr_db(chain, target[wrapped])
    float_db = snr_db(beam[wrapped], target[wrapped])
    label = "chain" if width == 8 else "4-bit chain"
    bench.log.info("%s beam SNR: chips %.3f dB, float64 delay-and-sum %.3f dB", label, chain_db, float_db)
    print(f"{label} beam SNR: chips {chain_db:.3f} dB, float64 {float_db:.3f} dB")
    assert abs(chain_db - float_db) <= 0.1, f"beam SNR of the chain {chain_db:.3f} dB, float64 {float_db:.3f} dB"


@chain_test(cycles=15000)
async def test_chain_beam_snr(bench):
    await beam_snr(bench)


# The chain adds three beams, so the tail multiplier is a third of the single chip's.
CHAIN_FD_SCALE = 5 | 15 << 16
CHAIN_FD_SCALE_4BIT = 13 | 18 << 16
FD_SCALES = {8: CHAIN_FD_SCALE, 4: CHAIN_FD_SCALE_4BIT}


async def fractional_delay_accuracy(bench, width=8):
    """Every chip delays one multitone by the same mu per beam, and the tail's beams are compared with float64."""
    rng = bench.rng
    coefs = reference.quantize_coefs(reference.design_farrow_cubic(FD_BAND))
    scale = FD_SCALES[width]
    configs = [bench.config(index, mode=2, coefs=coefs, scales=np.full(64, scale), width=width)
               for index in range(CHIPS)]
    steps = configs[0].beams
    mu = np.array([(s * 65536) // steps + 65536 // (2 * steps) for s in range(steps)])
    banks = [Bank(width=width, c0=np.tile(mu, SHAPES[width][1] // steps)) for _ in range(CHIPS)]
    load = int(rng.integers(0, 1 << 40))
    runs = await bench.bring_up(configs, banks, load)
    n = configs[0].n

    x = reference.multitone(FD_BAND, FD_LENGTH, seed=1, width=width)
    lead = 256
    origin = runs[0].t_start
    aps = 2 * antennas_of(width)
    for chip, run in zip(bench.chips, runs):
        stamps = np.arange(first_stamp(chip, lead, n, run), origin + n * (FD_LENGTH + 200), n)
        index = ((stamps - origin) // n) % FD_LENGTH
        samples = np.zeros((stamps.size, aps, 2), dtype=np.int64)
        samples[:, :, 0] = x.real[index][:, None]
        samples[:, :, 1] = x.imag[index][:, None]
        chip.send(stream(rng, stamps, n, lead, samples, None, (1, 64), width=width))

    settle = 64
    last = origin + n * (settle + FD_LENGTH) + 64
    await bench.wait_frames(last)
    models = bench.models(runs, last + 64)
    sent, expected = bench.expectation(models)
    packets = bench.tail.packets
    bench.soft(check_stream, packets, expected, origin, last)
    check_sent_frames(bench, sent, origin, last)

    chain_db = fd_error_of_rows(packet_rows(packets), x, mu, origin, n, settle, CHIPS * antennas_of(width), scale,
                                width=width)
    float_db = reference.fd_error_db(coefs, FD_BAND, fixed=False, mu_steps=steps, length=FD_LENGTH, seed=1,
                                     width=width)
    label = "chain" if width == 8 else "4-bit chain"
    bench.log.info("%s fractional-delay error over %.2f of Nyquist: %.2f dB, float64 %.2f dB",
                   label, FD_BAND, chain_db, float_db)
    print(f"{label} fractional-delay error: {chain_db:.2f} dB, float64 {float_db:.2f} dB")
    assert abs(chain_db - float_db) <= 1.0, f"chain error {chain_db:.2f} dB, float64 {float_db:.2f} dB, more than 1 dB apart"


@chain_test(cycles=16000)
async def test_chain_fractional_delay_accuracy(bench):
    await fractional_delay_accuracy(bench)
