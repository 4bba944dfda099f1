"""Output beat of one vector."""

from .consts import STD_80211, bits_per_dim


def beat(llr, qam, nstreams, std, tone, symbol, flags, last):
    """flags holds rank_def, zsat, ped_sat, llr_clip and perr as booleans."""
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
    for bit, name in enumerate(("rank_def", "zsat", "ped_sat", "llr_clip", "perr")):
        if flags[name]:
            tuser |= 1 << (22 + bit)
    return tdata, tkeep, tuser, int(bool(last))


def format_beat(tdata, tkeep, tuser, tlast):
    return f"{tdata:064x} {tkeep:08x} {tuser:08x} {tlast:x}"
