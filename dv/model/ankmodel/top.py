"""Whole build S data path, from register settings and input beats to LLR beats."""

from dataclasses import dataclass, field

from . import framing, ingest, kbest, ksel, llr, out, pilot, prior, qrd, rotate
from .consts import K_AUTO, K_CODES, N_ANT_FULL, ant_w, h_beats


@dataclass
class Settings:
    nstreams: int = 4
    qam: list = field(default_factory=lambda: [2, 2, 2, 2])
    k: int = 8
    std: int = 0
    clip: int = 127
    n0reg: int = 0
    tones: int = 1024
    symbols: int = 8
    rank_thresh: int = 0
    apriori: bool = False
    pilot: bool = False
    pilot_amp: int = 0
    pilot_gain: int = 0
    t16: int = ksel.T16_RESET
    t4: int = ksel.T4_RESET
    share16: int = ksel.SHARE16_RESET

    @property
    def auto(self):
        return self.k == K_AUTO

    def registers(self):
        k_code = ksel.K_CODE_OF[self.k]
        mode = self.nstreams | (k_code << 4) | (self.std << 8) | (int(self.apriori) << 9) | (self.clip << 16)
        mode |= (int(self.pilot) << 10) | (self.pilot_amp << 11) | (self.pilot_gain << 12)
        qam = sum(code << (4 * j) for j, code in enumerate(self.qam))
        size = (self.tones - 1) | ((self.symbols - 1) << 16)
        return mode, qam, self.n0reg, size, self.rank_thresh

    def ksel(self):
        """CFG_KSEL."""
        return ksel.word(self.t16, self.t4, self.share16)

    @classmethod
    def from_registers(cls, mode, qam, n0, size, rank_thresh, n_ant=N_ANT_FULL, ksel_word=None):
        """Settings as a build of n_ant antennas reads its registers.

        The stream count's bit 3 and the QAM codes of streams 4 to 7 exist only at eight
        antennas, so a smaller build reads them as zero.
        """
        width = ant_w(n_ant)
        if ksel_word is None:
            ksel_word = ksel.word(ksel.T16_RESET, ksel.T4_RESET, ksel.SHARE16_RESET)
        t16, t4, share16 = ksel.fields(ksel_word)
        return cls(
            nstreams=mode & (0xF if width > 4 else 0x7),
            qam=[(qam >> (4 * j)) & 3 for j in range(width)],
            k=K_CODES[(mode >> 4) & 3],
            std=(mode >> 8) & 1,
            clip=(mode >> 16) & 0x7F,
            n0reg=n0,
            tones=(size & 0x3FF) + 1,
            symbols=((size >> 16) & 0xFFF) + 1,
            rank_thresh=rank_thresh & 0xFFFF,
            apriori=bool((mode >> 9) & 1),
            pilot=bool((mode >> 10) & 1),
            pilot_amp=(mode >> 11) & 1,
            pilot_gain=(mode >> 12) & 3,
            t16=t16,
            t4=t4,
            share16=share16,
        )

    def check(self, antennas=N_ANT_FULL, qam_max=3, k_max=16):
        if not 1 <= self.nstreams <= antennas:
            raise ValueError(f"stream count {self.nstreams} is illegal")
        if self.auto:
            if not ksel.legal(self.t16, self.t4, self.share16):
                raise ValueError(f"CFG_KSEL {self.ksel():06x} of an AUTO packet is illegal")
        elif self.k not in (4, 8, 16) or self.k > k_max:
            raise ValueError(f"K={self.k} is illegal")
        if any(code > qam_max for code in self.qam[:self.nstreams]):
            raise ValueError(f"QAM codes {self.qam} exceed the build")
        if not 1 <= self.clip <= 127:
            raise ValueError(f"clip level {self.clip} is illegal")


@dataclass
class Vector:
    tone: int
    symbol: int
    tdata: int
    tkeep: int
    tuser: int
    tlast: int
    flags: dict
    z: tuple = None
    paths: list = None
    llr: object = None
    notes: dict = None
    agree: tuple = (0, 0)
    priors: tuple = None
    penalties: list = None
    pilot_codes: list = None
    k: int = 8


@dataclass
class PacketResult:
    settings: Settings
    derived: tuple
    tones: list
    vectors: list
    h_errors: int
    y_errors: int
    prior_errors: int = 0
    pilot: list = None
    phase_regs: list = None
    l_n0: int = 0
    limit: int = 0
    cut: int = 0
    cumulative: list = None

    @property
    def codes(self):
        return [t.code for t in self.tones]

    def counts(self, priors=False, kauto=False):
        """Counts of the packet, with those of the prior stream when priors is set and the
        CNT_K4 and CNT_K16 events when kauto is set."""
        counts = {
            "tones": self.settings.tones,
            "symbols": self.settings.symbols,
            "vectors": len(self.vectors),
            "h_proto_err": self.h_errors,
            "y_proto_err": self.y_errors,
            "rank_def_tones": sum(1 for t in self.tones if t.rank_def),
            "zsat": sum(1 for v in self.vectors if v.flags["zsat"]),
            "ped_sat": sum(1 for v in self.vectors if v.flags["ped_sat"]),
            "llr_clip": sum(1 for v in self.vectors if v.flags["llr_clip"]),
            "perr": sum(1 for v in self.vectors if v.flags["perr"]),
        }
        if priors:
            counts["prior_proto_err"] = self.prior_errors
            counts["extr"] = sum(1 for v in self.vectors if v.flags["extr"])
        if kauto:
            counts["k4"] = sum(1 for v in self.vectors if self.settings.auto and v.k == 4)
            counts["k16"] = sum(1 for v in self.vectors if self.settings.auto and v.k == 16)
        return counts


@dataclass
class Tone:
    e_t: int
    qrd: object
    zero_h: bool = False
    r_min: int = 0
    code: int = 0

    @property
    def rank_def(self):
        return self.qrd.rank_def


def run_packet(settings, h_framed, y_framed, keep_debug=False, n_ant=N_ANT_FULL, prior_framed=None,
               pilot_state=None, kmax=16):
    """prior_framed holds the framed prior beats of an APRIORI packet. pilot_state carries the
    tracked-symbol count and PILOT_PHASE registers from packet to packet (pilot.State). kmax is
    the build's largest K, which limits the K of every tone of an AUTO packet."""
    cfg = settings
    if cfg.apriori and prior_framed is None:
        raise ValueError("an APRIORI packet needs its framed prior beats")
    derived = ingest.derive(cfg.n0reg)
    sqrt_n0, inv_mant, inv_exp, n0_zero = derived
    width = ant_w(n_ant)
    beats = h_beats(n_ant)
    qam = list(cfg.qam) + [0] * (width - len(cfg.qam))

    l_n0, limit = ksel.derive(sqrt_n0, cfg.tones, cfg.share16)

    # QRD and code of every tone
    tones = []
    for t in range(cfg.tones):
        h_re, h_im = framing.h_matrix(*h_framed.data[beats * t:beats * (t + 1)])
        a_re, a_im, x, e_t = ingest.ingest_tone(h_re, h_im, qam, cfg.nstreams, sqrt_n0, n_ant)
        tone = Tone(e_t, qrd.qrd_tone(a_re, a_im, x, cfg.nstreams, cfg.rank_thresh, n_ant))
        tone.zero_h = not (a_re.any() or a_im.any())
        tone.r_min = ksel.r_min(tone.qrd.diag, cfg.nstreams)
        tone.code = ksel.code_of(tone.r_min, e_t, l_n0, tone.zero_h, tone.qrd.rank_def)
        tones.append(tone)

    # Cut of the packet, which a fixed-K packet has too
    tone_codes = [t.code for t in tones]
    cut = ksel.cut_of(tone_codes, limit, cfg.t16)

    track = None
    if cfg.pilot:
        if pilot_state is None:
            pilot_state = pilot.State(n_ant)
        track = pilot.PacketTrack(cfg, pilot_state)

    # Detection of every y in order
    vectors = []
    count = cfg.tones * cfg.symbols
    for n in range(count):
        tone, symbol = n % cfg.tones, n // cfg.tones
        t = tones[tone]
        y_re, y_im = framing.y_vector(y_framed.data[n], width)
        z_re, z_im, zsat = rotate.rotate(t.qrd.QH_re, t.qrd.QH_im, y_re, y_im, t.e_t, n_ant)
        row_qam = [qam[p] for p in t.qrd.perm]
        slices = t.qrd.slices
        codes = None

        # Phase rotation and pilot tap
        if track:
            if tone == 0:
                track.begin_symbol(symbol)
            z_re, z_im, slices, turned_sat = track.rotate(z_re, z_im, slices, t.qrd.perm, cfg.nstreams)
            zsat = zsat or turned_sat
            tuser = y_framed.tuser[n] if y_framed.tuser else None
            codes = pilot.codes_of(tuser, width) if tuser is not None else None
            if codes is not None:
                track.add(z_re, z_im, slices, t.qrd.perm, row_qam, codes, cfg.nstreams)

        priors, tables, prior_perr = None, None, False
        if cfg.apriori:
            priors, tables = prior.vector_tables(prior_framed.data[n], qam, cfg.nstreams, cfg.std, t.qrd.perm,
                                                 cfg.n0reg, inv_exp, t.e_t, n_ant)
            prior_perr = prior_framed.perr[n]
        k = ksel.select(t.code, cut, cfg.t4, kmax) if cfg.auto else cfg.k
        paths, stages = kbest.detect(z_re, z_im, slices, t.qrd.perm, row_qam, cfg.nstreams,
                                     k, n_ant, tables)
        result = llr.llr_vector(paths, t.qrd.perm, qam, cfg.nstreams, t.e_t, cfg.n0reg,
                                inv_mant, inv_exp, n0_zero, cfg.clip, cfg.std, n_ant, priors)
        flags = {
            "rank_def": t.qrd.rank_def,
            "zsat": zsat,
            "ped_sat": result.ped_sat,
            "llr_clip": result.llr_clip,
            "perr": y_framed.perr[n] or prior_perr,
            "extr": cfg.apriori,
            "pilot": codes is not None,
        }
        kfield = ksel.K_CODE_OF[k] if cfg.auto else 0
        beat = out.beat(result, qam, cfg.nstreams, cfg.std, tone, symbol, flags, n == count - 1, kfield)
        vector = Vector(tone, symbol, *beat, flags)
        vector.k = k
        vector.notes = kbest.search_notes(stages, cfg.nstreams)
        vector.agree = out.agree_masks(result, qam, cfg.std)
        if keep_debug:
            vector.z = (z_re, z_im)
            vector.paths = paths
            vector.llr = result
            vector.priors = priors
            vector.penalties = tables
            vector.pilot_codes = codes
        vectors.append(vector)
        if track and tone == cfg.tones - 1:
            track.end_symbol()

    prior_errors = prior_framed.errors if cfg.apriori else 0
    result = PacketResult(cfg, derived, tones, vectors, h_framed.errors, y_framed.errors, prior_errors)
    result.l_n0, result.limit, result.cut = l_n0, limit, cut
    result.cumulative = ksel.cumulative(tone_codes)
    if track:
        result.pilot = track.history
        result.phase_regs = list(pilot_state.phase_regs)
    return result


def run(packets, h_stream, y_stream, keep_debug=False, n_ant=N_ANT_FULL, prior_stream=(), kmax=16):
    """packets: Settings in commit order; h_stream, y_stream, prior_stream: framing.Beat lists as sent.

    n_ant is the build's antenna count. H rows and y antennas from n_ant up are not read,
    and a tone takes ANT_W / 2 H beats. The prior stream carries beats for the APRIORI
    packets only.
    """
    h = framing.frame(h_stream, [h_beats(n_ant) * p.tones for p in packets], [p.tones for p in packets],
                      framing.h_index_of(n_ant))
    y = framing.frame(y_stream, [p.tones * p.symbols for p in packets], [p.tones for p in packets],
                      framing.y_index, pilot.INDEX_MASK)
    p = framing.frame_prior(prior_stream, packets)
    state = pilot.State(n_ant)
    return [run_packet(s, hf, yf, keep_debug, n_ant, pf, state, kmax) for s, hf, yf, pf in zip(packets, h, y, p)]
