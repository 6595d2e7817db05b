# Channel and receiver impairments

import numpy as np

from .ofdm import SAMPLE_RATE

# Tapped-delay profiles as (delay in ns, power in dB)
PROFILES = {
    "short": [(0, 0.0), (30, -2.0), (70, -5.0), (120, -9.0), (200, -14.0)],
    "medium": [(0, -1.0), (110, 0.0), (260, -2.0), (450, -4.0), (700, -7.0), (1000, -11.0)],
    "long": [(0, -2.0), (350, 0.0), (900, -1.5), (1600, -3.5), (2400, -6.0),
             (3300, -9.0), (4200, -13.0)],
}

# The medium profile stretched to the RMS spreads of estimator classes 1 and 2
PROFILES["medium_150ns"] = [(delay * 150.0 / 231.93, power) for delay, power in PROFILES["medium"]]
PROFILES["medium_400ns"] = [(delay * 400.0 / 231.93, power) for delay, power in PROFILES["medium"]]

INTERPOLATOR_TAPS = 32
INTERPOLATOR_PHASES = 4096
INTERPOLATOR_CUTOFF = 0.8
FADING_STEP = 16
SINUSOIDS = 16
CHUNK = 1 << 16


def profile_taps(name):
    """Tap delays in samples and linear powers that sum to one."""
    taps = PROFILES[name]
    delays = np.array([delay for delay, _ in taps], dtype=float) * 1e-9 * SAMPLE_RATE
    powers = 10.0 ** (np.array([power for _, power in taps]) / 10.0)
    return delays, powers / powers.sum()


def rms_delay_spread_ns(name):
    delays, powers = profile_taps(name)
    seconds = delays / SAMPLE_RATE
    mean = np.sum(powers * seconds)
    return float(np.sqrt(np.sum(powers * seconds ** 2) - mean ** 2) * 1e9)


def _interpolator_table():
    half = INTERPOLATOR_TAPS // 2
    fraction = np.arange(INTERPOLATOR_PHASES) / INTERPOLATOR_PHASES
    offsets = np.arange(-half + 1, half + 1)[None, :] - fraction[:, None]
    ratio = np.clip(offsets / half, -1.0, 1.0)
    window = np.i0(8.0 * np.sqrt(1.0 - ratio ** 2)) / np.i0(8.0)
    return INTERPOLATOR_CUTOFF * np.sinc(INTERPOLATOR_CUTOFF * offsets) * window


_TABLE = _interpolator_table()


def sample_at(signal, positions):
    """Band-limited values of signal at fractional sample positions, zero outside."""
    signal = np.asarray(signal, dtype=complex)
    positions = np.asarray(positions, dtype=float)
    output = np.zeros(positions.size, dtype=complex)
    half = INTERPOLATOR_TAPS // 2

    # Take whole-sample positions straight from the signal
    if np.all(positions == np.round(positions)):
        index = positions.astype(np.int64)
        inside = (index >= 0) & (index < signal.size)
        output[inside] = signal[index[inside]]
        return output

    padded = np.concatenate([np.zeros(INTERPOLATOR_TAPS, dtype=complex), signal,
                             np.zeros(INTERPOLATOR_TAPS, dtype=complex)])
    for start in range(0, positions.size, CHUNK):
        part = positions[start:start + CHUNK]

        # Skip chunks that only reach zero input, which is common in sparse scenes
        low = int(np.floor(np.min(part))) - half
        high = int(np.ceil(np.max(part))) + half + 1
        if not np.any(signal[max(low, 0):max(min(high, signal.size), 0)]):
            continue
        base = np.floor(part)
        phase = np.round((part - base) * INTERPOLATOR_PHASES).astype(np.int64)
        base = base.astype(np.int64) + (phase == INTERPOLATOR_PHASES)
        phase %= INTERPOLATOR_PHASES
        valid = (base > -half) & (base < signal.size + half)
        index = (np.clip(base, -half, signal.size + half - 1)[:, None]
                 + np.arange(-half + 1, half + 1)[None, :] + INTERPOLATOR_TAPS)
        values = np.sum(padded[index] * _TABLE[phase], axis=1)
        output[start:start + CHUNK] = np.where(valid, values, 0)
    return output


def fading(rng, count, doppler_hz):
    """Unit-power Rayleigh process, sum of sinusoids (Zheng and Xiao model)."""
    theta = rng.uniform(-np.pi, np.pi)
    alpha = (2 * np.pi * np.arange(1, SINUSOIDS + 1) - np.pi + theta) / (4 * SINUSOIDS)
    phase_i = rng.uniform(-np.pi, np.pi, SINUSOIDS)
    phase_q = rng.uniform(-np.pi, np.pi, SINUSOIDS)
    coarse = np.arange(0, count + FADING_STEP, FADING_STEP)
    omega = 2 * np.pi * doppler_hz * coarse[:, None] / SAMPLE_RATE
    real = np.sum(np.cos(omega * np.cos(alpha)[None, :] + phase_i[None, :]), axis=1)
    imag = np.sum(np.cos(omega * np.sin(alpha)[None, :] + phase_q[None, :]), axis=1)
    slow = (real + 1j * imag) / np.sqrt(SINUSOIDS)
    fine = np.arange(count)
    return np.interp(fine, coarse, slow.real) + 1j * np.interp(fine, coarse, slow.imag)


def mean_power_gains(config, ports, antennas):
    """Mean power gain of every link, (antennas, ports)."""
    profile = config.get("profile", "identity")
    if profile == "flat":
        matrix = np.array([[complex(*entry) for entry in row] for row in config["matrix"]])
        return np.abs(matrix) ** 2
    if profile == "identity" and ports == antennas:
        return np.eye(antennas)
    return np.ones((antennas, ports))


def fixed_matrix(config, ports, antennas):
    """Matrix (antennas, ports) of a fixed channel, or None for a fading profile."""
    profile = config.get("profile", "identity")
    if profile == "flat":
        return np.array([[complex(*entry) for entry in row] for row in config["matrix"]])
    if profile == "identity":
        return np.eye(antennas) if ports == antennas else np.ones((antennas, ports))
    return None


def apply_channel(transmit, config, count, rng, antennas=2):
    """Received samples (antennas, count) of one cell.

    transmit holds (ports, samples) at the cell's own clock. The cell's
    first sample reaches the receiver at delay_samples, and a sample-clock
    offset of sco_ppm stretches the cell's timeline.
    """
    ports = transmit.shape[0]
    delay = config.get("delay_samples", 0.0)
    ratio = 1.0 + config.get("sco_ppm", 0.0) * 1e-6
    timeline = (np.arange(count) - delay) * ratio
    profile = config.get("profile", "identity")
    amplitude = 10.0 ** (config.get("power_db", 0.0) / 20.0)
    received = np.zeros((antennas, count), dtype=complex)

    # Fixed matrix channels
    matrix = fixed_matrix(config, ports, antennas)
    if matrix is not None:
        for port in range(ports):
            shifted = sample_at(transmit[port], timeline)
            for antenna in range(antennas):
                received[antenna] += matrix[antenna, port] * shifted
    else:
        delays, powers = profile_taps(profile)
        doppler = config.get("doppler_hz", 0.0)
        for delay_tap, power in zip(delays, powers):
            for port in range(ports):
                shifted = sample_at(transmit[port], timeline - delay_tap * ratio)
                for antenna in range(antennas):
                    received[antenna] += np.sqrt(power) * fading(rng, count, doppler) * shifted

    # Frequency offset, continuous from the first sample
    cfo = config.get("cfo_hz", 0.0)
    ramp = config.get("cfo_ramp_hz_per_s", 0.0)
    if cfo or ramp:
        seconds = np.arange(count) / SAMPLE_RATE
        phase = 2 * np.pi * (cfo * seconds + 0.5 * ramp * seconds ** 2) + config.get("cfo_phase", 0.0)
        received *= np.exp(1j * phase)[None, :]
    return amplitude * received


def add_noise(received, noise_power, rng):
    shape = received.shape
    noise = rng.standard_normal(shape) + 1j * rng.standard_normal(shape)
    return received + np.sqrt(noise_power / 2.0) * noise


def iq_imbalance(received, gain_db, phase_deg):
    """Imbalance on the Q branch: Q' = g (Q cos(phi) - I sin(phi))."""
    gain = 10.0 ** (gain_db / 20.0)
    phi = np.deg2rad(phase_deg)
    return received.real + 1j * gain * (received.imag * np.cos(phi) - received.real * np.sin(phi))
