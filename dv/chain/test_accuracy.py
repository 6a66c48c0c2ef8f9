"""Accuracy through the chain: beam SNR and fractional-delay error of the tail against float64."""

import numpy as np

from chain_env import CHIPS, SLACK, chain_test, check_sent_frames, first_stamp
from ngp_env import (APS, ANTENNAS, BEAMS, FD_BAND, FD_LENGTH, SNR_BAND, SNR_LENGTH, check_stream, fd_error_of_rows,
                     packet_rows, snr_db, stream)
from ngp_model import reference
from ngp_model.tables import Bank

# The beam of three chips is about three times that of one, so the tail gain is a quarter of the single
# chip's, which keeps the output clear of saturation.
CHAIN_SCALE = 24 | 16 << 16


def chain_point_source(coefs, chips=CHIPS, band=SNR_BAND, length=SNR_LENGTH, seed=5):
    """One noise-like source at every antenna of every chip, each chip with its own geometry and noise.

    Returns the samples and c0 of each chip, the float64 beam of the whole chain and the target.
    """
    rng = np.random.default_rng(seed)
    frequency = np.abs(np.fft.fftfreq(length))
    shape = (frequency <= band / 2).astype(float)
    source = np.fft.ifft(shape * (rng.standard_normal(length) + 1j * rng.standard_normal(length)))
    source /= np.sqrt(np.mean(np.abs(source) ** 2))
    samples, offsets = [], []
    beam = np.zeros(length, dtype=complex)
    for _ in range(chips):
        geometric = rng.uniform(0, 6, ANTENNAS)
        c0 = np.round((8.0 - geometric) * 65536).astype(np.int64)
        lane_delay = c0 / 65536
        received = reference.fractional_delay(np.tile(source, (ANTENNAS, 1)), geometric)
        received += (rng.standard_normal((ANTENNAS, length))
                     + 1j * rng.standard_normal((ANTENNAS, length))) / np.sqrt(2)
        amplitude = 20.0 / np.sqrt(np.mean(np.abs(received) ** 2) / 2)
        quantized = np.clip(np.round(received.real * amplitude), -128, 127) \
            + 1j * np.clip(np.round(received.imag * amplitude), -128, 127)
        for a in range(ANTENNAS):
            whole = int(np.floor(lane_delay[a]))
            beam += np.roll(reference.farrow_float(np.asarray(coefs) / 65536, quantized[a], lane_delay[a] - whole),
                            16 + whole)
        samples.append(quantized)
        offsets.append(c0)
    target = reference.fractional_delay(source, 8.0 + 3 + 16)
    return samples, offsets, beam, target


@chain_test(cycles=15000)
async def test_chain_beam_snr(bench):
    rng = bench.rng
    coefs = reference.quantize_coefs(reference.design_farrow_cubic(SNR_BAND))
    samples, offsets, beam, target = chain_point_source(coefs)
    configs = [bench.config(index, mode=0, coefs=coefs, scales=np.full(64, CHAIN_SCALE)) for index in range(CHIPS)]
    banks = [Bank(c0=np.repeat(c0[:, None], BEAMS, axis=1)) for c0 in offsets]
    load = int(rng.integers(0, 1 << 40))
    runs = await bench.bring_up(configs, banks, load)

    origin = runs[0].t_start
    settle = 256
    for chip, run, chip_samples in zip(bench.chips, runs, samples):
        stamps = np.arange(first_stamp(chip, 8, 1, run), origin + settle + SNR_LENGTH + SLACK)
        index = (stamps - origin) % SNR_LENGTH
        data = np.zeros((stamps.size, APS, 2), dtype=np.int64)
        data[:, 0::2, 0] = chip_samples.real[:, index].T
        data[:, 0::2, 1] = chip_samples.imag[:, index].T
        chip.send(stream(rng, stamps, 1, 8, data, None, (1, 64)))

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
    bench.log.info("chain beam SNR: chips %.3f dB, float64 delay-and-sum %.3f dB", chain_db, float_db)
    print(f"chain beam SNR: chips {chain_db:.3f} dB, float64 {float_db:.3f} dB")
    assert abs(chain_db - float_db) <= 0.1, f"beam SNR of the chain {chain_db:.3f} dB, float64 {float_db:.3f} dB"


# The chain adds three beams, so the tail multiplier is a third of the single chip's.
CHAIN_FD_SCALE = 5 | 15 << 16


@chain_test(cycles=16000)
async def test_chain_fractional_delay_accuracy(bench):
    """Every chip delays one multitone by the same mu per beam, and the tail's beams are compared with float64."""
    rng = bench.rng
    coefs = reference.quantize_coefs(reference.design_farrow_cubic(FD_BAND))
    steps = 16
    mu = np.array([(s * 65536) // steps + 65536 // (2 * steps) for s in range(steps)])
    configs = [bench.config(index, mode=2, coefs=coefs, scales=np.full(64, CHAIN_FD_SCALE)) for index in range(CHIPS)]
    banks = [Bank(c0=np.tile(mu, 2)) for _ in range(CHIPS)]
    load = int(rng.integers(0, 1 << 40))
    runs = await bench.bring_up(configs, banks, load)
    n = configs[0].n

    x = reference.multitone(FD_BAND, FD_LENGTH, seed=1)
    lead = 256
    origin = runs[0].t_start
    for chip, run in zip(bench.chips, runs):
        stamps = np.arange(first_stamp(chip, lead, n, run), origin + n * (FD_LENGTH + 200), n)
        index = ((stamps - origin) // n) % FD_LENGTH
        samples = np.zeros((stamps.size, APS, 2), dtype=np.int64)
        samples[:, :, 0] = x.real[index][:, None]
        samples[:, :, 1] = x.imag[index][:, None]
        chip.send(stream(rng, stamps, n, lead, samples, None, (1, 64)))

    settle = 64
    last = origin + n * (settle + FD_LENGTH) + 64
    await bench.wait_frames(last)
    models = bench.models(runs, last + 64)
    sent, expected = bench.expectation(models)
    packets = bench.tail.packets
    bench.soft(check_stream, packets, expected, origin, last)
    check_sent_frames(bench, sent, origin, last)

    chain_db = fd_error_of_rows(packet_rows(packets), x, mu, origin, n, settle, CHIPS * ANTENNAS, CHAIN_FD_SCALE)
    float_db = reference.fd_error_db(coefs, FD_BAND, fixed=False, mu_steps=steps, length=FD_LENGTH, seed=1)
    bench.log.info("chain fractional-delay error over %.2f of Nyquist: %.2f dB, float64 %.2f dB",
                   FD_BAND, chain_db, float_db)
    print(f"chain fractional-delay error: {chain_db:.2f} dB, float64 {float_db:.2f} dB")
    assert abs(chain_db - float_db) <= 1.0, f"chain error {chain_db:.2f} dB, float64 {float_db:.2f} dB, more than 1 dB apart"
