"""Output beat of one vector."""

from .consts import N_ANT_FULL, STD_80211, ant_w, bits_per_dim

O_TUSER_K = 29


def beat(llr, qam, nstreams, std, tone, symbol, flags, last, kfield=0):
    """flags holds rank_def, zsat, ped_sat, llr_clip, perr and, for a vector of an APRIORI
    packet, extr as booleans, and pilot for a vector taken as a pilot. kfield is the K code of
    a vector of an AUTO packet and 0 in other packets."""
    tdata = 0
    tkeep = 0
    for j in range(nstreams):
        q = bits_per_dim(qam[j])
        for n in range(q):
            if std == STD_80211:
                places = ((8 * j + n, llr.llr_i[j][n]), (8 * j + q + n, llr.llr_q[j][n]))
            else:
                places = ((8 * j + 2 * n, llr.llr_i[j][n]), (8 * j + 2 * n + 1, llr.llr_q[j][n]))
            for byte, value in places:
                tdata |= (value & 0xFF) << (8 * byte)
                tkeep |= 1 << byte

    tuser = (tone & 0x3FF) | ((symbol & 0xFFF) << 10)
    for bit, name in enumerate(("rank_def", "zsat", "ped_sat", "llr_clip", "perr", "extr", "pilot")):
        if flags.get(name):
            tuser |= 1 << (22 + bit)
    tuser |= (kfield & 3) << O_TUSER_K
    return tdata, tkeep, tuser, int(bool(last))


def byte_of(j, dim, n, q, std):
    """Byte of a stream's LLR in the beat, by the standard's bit order."""
    if std == STD_80211:
        return 8 * j + n + (q if dim else 0)
    return 8 * j + 2 * n + dim


def agree_masks(llr, qam, std):
    """Bytes whose bit no path has at 1, and bytes whose bit no path has at 0."""
    zero = 0
    one = 0
    for j, dim, n in llr.agree_zero:
        zero |= 1 << byte_of(j, dim, n, bits_per_dim(qam[j]), std)
    for j, dim, n in llr.agree_one:
        one |= 1 << byte_of(j, dim, n, bits_per_dim(qam[j]), std)
    return zero, one


def format_beat(tdata, tkeep, tuser, tlast, n_ant=N_ANT_FULL):
    """One line of llr.hex: tdata of 16 ANT_W digits, tkeep of 2 ANT_W, tuser and tlast."""
    width = ant_w(n_ant)
    return f"{tdata:0{16 * width}x} {tkeep:0{2 * width}x} {tuser:08x} {tlast:x}"


def keep_of(qam, nstreams):
    """tkeep of a beat: the 2q bytes of every active stream."""
    keep = 0
    for j in range(nstreams):
        keep |= ((1 << (2 * bits_per_dim(qam[j]))) - 1) << (8 * j)
    return keep
