import numpy as np

COEF_W = 14
COEF_FRAC = 13
COEF_MAX = (1 << COEF_W) - 1
RAW_W = 15
RAW_MAX = (1 << RAW_W) - 1
PED_MAX = (1 << 10) - 1
E_MAX = (1 << 16) - 1
LSB = 2.0**-COEF_FRAC


def solve_double(s_raw, c_raw, a_s, a_c, b_s, b_c, ped_s, ped_c):
    """Double-precision solve, clamped like the block: returns e, f, E, F."""
    s = np.asarray(s_raw, dtype=np.float64) - np.asarray(ped_s, dtype=np.float64)
    c = np.asarray(c_raw, dtype=np.float64) - np.asarray(ped_c, dtype=np.float64)
    e = (np.asarray(a_s) * LSB) * s - (np.asarray(a_c) * LSB) * c
    f = (np.asarray(b_c) * LSB) * c - (np.asarray(b_s) * LSB) * s
    e_clamped = np.clip(e, 0.0, float(E_MAX))
    f_clamped = np.minimum(np.maximum(f, 0.0), e_clamped)
    return e, f, e_clamped, f_clamped


def solve_exact(s_raw, c_raw, a_s, a_c, b_s, b_c, ped_s, ped_c):
    """The integer solve as the specification writes it: returns E, F, sat."""
    s_raw = np.asarray(s_raw, dtype=np.int64)
    c_raw = np.asarray(c_raw, dtype=np.int64)
    s = s_raw - np.asarray(ped_s, dtype=np.int64)
    c = c_raw - np.asarray(ped_c, dtype=np.int64)
    e = np.asarray(a_s, dtype=np.int64) * s - np.asarray(a_c, dtype=np.int64) * c
    f = np.asarray(b_c, dtype=np.int64) * c - np.asarray(b_s, dtype=np.int64) * s
    half = 1 << (COEF_FRAC - 1)
    e_out = np.clip((e + half) >> COEF_FRAC, 0, E_MAX)
    f_out = np.minimum(np.maximum((f + half) >> COEF_FRAC, 0), e_out)
    sat = (s_raw == RAW_MAX) | (c_raw == RAW_MAX)
    return e_out, f_out, sat


def exact_coefficients(h_s, h_c):
    """Exact solution of S = hS*E + (1-hS)*F, C = hC*E + (1-hC)*F."""
    h_s = np.asarray(h_s, dtype=np.float64)
    h_c = np.asarray(h_c, dtype=np.float64)
    det = h_s - h_c
    a_s = (1.0 - h_c) / det
    a_c = (1.0 - h_s) / det
    b_s = h_c / det
    b_c = h_s / det
    return a_s, a_c, b_s, b_c


def program_coefficient(value):
    """Nearest 14-bit register value with 13 fraction bits."""
    code = np.rint(np.asarray(value, dtype=np.float64) / LSB).astype(np.int64)
    if np.any(code < 0) or np.any(code > COEF_MAX):
        raise ValueError("coefficient outside the 14-bit range")
    return code


def draw_responses(rng, count):
    """hS and hC with every exact coefficient inside the 14-bit range."""
    h_c = rng.uniform(0.02, 0.40, count)
    low = np.maximum((1.0 + h_c) / 2.0, 2.0 * h_c) + 0.02
    h_s = low + (0.99 - low) * rng.random(count)
    return h_s, h_c


def shower_inputs(e_true, fem, h_s, h_c, ped_s, ped_c):
    """Noise-free raw inputs: returns S_raw, C_raw and the true F."""
    e_true = np.asarray(e_true, dtype=np.float64)
    f_true = np.asarray(fem, dtype=np.float64) * e_true
    s_exact = h_s * e_true + (1.0 - h_s) * f_true
    c_exact = h_c * e_true + (1.0 - h_c) * f_true
    s_raw = np.floor(s_exact + 0.5).astype(np.int64) + ped_s
    c_raw = np.floor(c_exact + 0.5).astype(np.int64) + ped_c
    return s_raw, c_raw, f_true


def largest_true_energy(fem, h_s, h_c, ped_s, ped_c):
    """Largest E_true whose noise-free inputs stay within 15 bits."""
    s_per_e = h_s + (1.0 - h_s) * fem
    c_per_e = h_c + (1.0 - h_c) * fem
    room_s = (RAW_MAX - ped_s - 0.5) / s_per_e
    room_c = (RAW_MAX - ped_c - 0.5) / c_per_e
    return np.minimum(room_s, room_c)


def shower_bound(coef_sum, s, c):
    """The specification's bound on |E_out - E_true| in LSB."""
    s = np.asarray(s, dtype=np.float64)
    c = np.asarray(c, dtype=np.float64)
    return 0.5 * coef_sum + 2.0**-14 * (np.abs(s) + np.abs(c)) + 0.5


def shower_bound_f(coef_sum_e, coef_sum_f, s, c):
    """Bound on |F_out - F_true|: F is clamped to E, so E's bound also applies."""
    return np.maximum(shower_bound(coef_sum_e, s, c), shower_bound(coef_sum_f, s, c))
