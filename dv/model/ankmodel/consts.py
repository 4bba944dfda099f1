"""Constants shared with the RTL package."""

ANT_MAX = 4
LAYERS_MAX = 2 * ANT_MAX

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

K_CODES = {0: 4, 1: 8, 2: 16}
STD_80211 = 0
STD_38211 = 1


def pam_levels(qam):
    return 2 << qam


def bits_per_dim(qam):
    return qam + 1


def level_of(idx, qam):
    return 2 * idx - (pam_levels(qam) - 1)


def index_of(level, qam):
    return (level + pam_levels(qam) - 1) // 2
