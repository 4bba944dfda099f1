"""Constants shared with the RTL package."""

ANT_MAX = 8
LAYERS_MAX = 2 * ANT_MAX

# Antennas of the full build, which every stage takes when no n_ant is given
N_ANT_FULL = 4

COL_SCALE = (46341, 20724, 10112, 5026)
COL_SCALE_SQ = (32768, 6554, 1560, 386)

NORM_TOP = 12
E_T_BASE = 30
QRD_W = 22
QRD_GUARD = 4
QRD_ITER = 12
CORDIC_KINV = 39797
QONE_LOG2 = 14

Z_W = 22
U_W = 24
E_W = 25
PED_W = 20
PED_SHIFT = 14
PED_MAX = (1 << PED_W) - 1
PEDC_W = 24
REG_X_W = 28
REG_X_FRAC = 8

BRANCHES = {
    4: (3, 3, 2, 2),
    8: (6, 6, 4, 4, 3, 3, 2, 2),
    16: (6, 6, 4, 4, 3, 3, 2, 2, 3, 3, 2, 2, 2, 2, 1, 1),
}

K_AUTO = "auto"
K_CODES = {0: 4, 1: 8, 2: 16, 3: K_AUTO}
STD_80211 = 0
STD_38211 = 1


def ant_w(n_ant):
    """Antennas that the stream ports and the model's results carry."""
    return max(int(n_ant), 4)


def h_beats(n_ant):
    return ant_w(n_ant) // 2


def norm_top(n_ant):
    return NORM_TOP - 1 if n_ant > 4 else NORM_TOP


def e_t_base(n_ant):
    return E_T_BASE - 1 if n_ant > 4 else E_T_BASE


def rank_scale(n_ant):
    """Factor on R_mm before the rank comparison, so RANK_THRESH keeps the 4x4 scale."""
    return 2 if n_ant > 4 else 1


def check_antennas(nstreams, n_ant):
    if not 1 <= nstreams <= n_ant <= ANT_MAX:
        raise ValueError(f"{nstreams} streams on {n_ant} antennas")


def pam_levels(qam):
    return 2 << qam


def bits_per_dim(qam):
    return qam + 1


def level_of(idx, qam):
    return 2 * idx - (pam_levels(qam) - 1)


def index_of(level, qam):
    return (level + pam_levels(qam) - 1) // 2
