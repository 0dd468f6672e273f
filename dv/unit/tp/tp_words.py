"""Words for the test-pattern decoder's bench, as LLR sums with what the model expects."""

from dataclasses import dataclass, field
from functools import cached_property

from model import encoder, profiles
from unit.tp_common import tp_decode_guarded

BITS = 8


def code(poly, fcr, n, k, erase_en=0, erase_max=0, ext_en=0, beta=0):
    fields = profiles.ProfileFields(poly=poly & 0xFF, fcr=fcr, n=n, k=k, depth=1, ext_en=ext_en, beta=beta,
                                    erase_en=erase_en, erase_max=erase_max)
    return profiles.CompiledProfile(fields)


def label(profile):
    return (f"RS({profile.n},{profile.k}) poly {0x100 | profile.poly:#x} fcr {profile.fcr}"
            f"{' erase_en' if profile.erase_en else ''}{f' ext beta {profile.beta}' if profile.ext_en else ''}")


@dataclass
class Word:
    profile: object
    eta: int
    sums: list
    screen_thr: int
    name: str = ""
    sent: list = None
    # request fields
    flags: int = 0
    route: int = 1
    list_size: int = 0
    passes: int = 0
    seq: int = None
    rob_idx: int = None
    slot: int = None
    fill: int = None
    # retention reads that fail: address -> number of reads
    ret_faults: dict = field(default_factory=dict)
    # expected handling of a parity error: None, "restart", "poison" or "stream"
    fault: str = None
    # what the bench saw
    take: int = None
    takes: list = field(default_factory=list)
    selection: int = None
    selections: list = field(default_factory=list)
    data: list = field(default_factory=list)
    data_start: int = None
    ext: list = field(default_factory=list)
    ext_start: int = None
    done: dict = None
    done_cycle: int = None
    pulses: tuple = None
    aborted_ok: bool = False
    flushed_in_stream: bool = None

    @cached_property
    def result(self):
        return tp_decode_guarded(self.profile, self.sums, self.eta, self.screen_thr)

    def describe(self):
        return f"{self.name or 'word'} seq {self.seq} {label(self.profile)} eta {self.eta}"

    def stored(self, address):
        return sum((int(value) & 0xFF) << (8 * bit) for bit, value in enumerate(self.sums[address]))


def sums_of(symbols, magnitudes):
    """LLR sums that decide ``symbols``, bit b with magnitude magnitudes[j][b]."""
    return [[-int(m) if symbol >> bit & 1 else int(m) for bit, m in enumerate(row)]
            for symbol, row in zip(symbols, magnitudes)]


def message_codeword(rng, profile):
    return encoder.encode(profile, [rng.randrange(256) for _ in range(profile.k)])


def planted_word(rng, profile, eta, thr, repair=0, whole=0, erasures=0, decoys=None, strong=(16, 100),
                 whole_strong=None, name=""):
    """A codeword with wrong symbols, as sums.

    ``repair`` wrong symbols differ in their least reliable bit and sit among
    the least reliable positions, so a pattern that flips them repairs them.
    ``whole`` wrong symbols take random values, with bits from ``whole_strong``
    when given. ``decoys`` correct positions carry one weak bit, less weak than
    the repaired ones, and fill the other test positions. ``erasures``
    positions get all-zero sums.
    """
    n = profile.n
    sent = message_codeword(rng, profile)
    symbols = list(sent)
    magnitudes = [[rng.randint(*strong) for _ in range(BITS)] for _ in range(n)]
    decoys = max(0, eta - repair) if decoys is None else decoys
    decoys = min(decoys, n - erasures - repair - whole)
    order = rng.sample(range(n), erasures + repair + whole + decoys)
    erased = order[:erasures]
    repaired = order[erasures:erasures + repair]
    wrong = order[erasures + repair:erasures + repair + whole]
    weak = order[erasures + repair + whole:]
    for j in repaired:
        bit = rng.randrange(BITS)
        symbols[j] ^= 1 << bit
        magnitudes[j][bit] = rng.randint(1, 6)
    for j in wrong:
        symbols[j] ^= rng.randint(1, 255)
        if whole_strong:
            magnitudes[j] = [rng.randint(*whole_strong) for _ in range(BITS)]
    for j in weak:
        magnitudes[j][rng.randrange(BITS)] = rng.randint(7, strong[0] - 4)
    sums = sums_of(symbols, magnitudes)
    for j in erased:
        sums[j] = [0] * BITS
    return Word(profile, eta, sums, thr, name=name, sent=sent)


def between_word(rng, profile, eta, thr, erasures=0, name="between"):
    """A word that pattern 0 decodes to one codeword and the flip of test position 0 to another.

    c2 = c1 + w with w of weight n - k + 1 and w(j0) a single bit. The word takes
    c2 at (n - k - f) / 2 positions of w's support and c1 elsewhere, the f
    erasures inside the rest of the support, and j0 is the least reliable
    position with w(j0)'s bit its least reliable one.
    """
    n, k, nk = profile.n, profile.k, profile.nk
    erasures -= erasures % 2
    while True:
        message = [0] * k
        message[rng.randrange(k)] = rng.randint(1, 255)
        w = encoder.encode(profile, message)
        support = [j for j in range(n) if w[j]]
        single = [j for j in support if bin(w[j]).count("1") == 1]
        if single:
            break
    j0 = rng.choice(single)
    rest = [j for j in support if j != j0]
    rng.shuffle(rest)
    taken = set(rest[:(nk - erasures) // 2])
    erased = rest[(nk - erasures) // 2:(nk - erasures) // 2 + erasures]
    c1 = message_codeword(rng, profile)
    c2 = [a ^ b for a, b in zip(c1, w)]
    symbols = [c2[j] if j in taken else c1[j] for j in range(n)]
    magnitudes = [[rng.randint(20, 63) for _ in range(BITS)] for _ in range(n)]
    magnitudes[j0] = [rng.randint(8, 63) for _ in range(BITS)]
    magnitudes[j0][w[j0].bit_length() - 1] = rng.randint(1, 2)
    others = [j for j in range(n) if j != j0 and j not in erased]
    for j in rng.sample(others, min(eta - 1, len(others))):
        magnitudes[j][rng.randrange(BITS)] = rng.randint(3, 7)
    sums = sums_of(symbols, magnitudes)
    for j in erased:
        sums[j] = [0] * BITS
    return Word(profile, eta, sums, thr, name=name)


def random_small_word(rng, profile, eta, thr, magnitude, erasures=0, name="random"):
    """Random sums of small magnitude: near many codewords of a high-rate code, with ties in M."""
    sums = [[rng.choice([-1, 1]) * rng.randint(1, magnitude) for _ in range(BITS)] for _ in range(profile.n)]
    for j in rng.sample(range(profile.n), erasures):
        sums[j] = [0] * BITS
    return Word(profile, eta, sums, thr, name=name)


def equal_word(rng, profile, eta, thr, magnitude, repair, whole, name="all equal"):
    """Every bit of every position with one magnitude: the test positions are 0 to eta - 1
    and each flips bit 0. The first ``repair`` positions are wrong in bit 0."""
    sent = message_codeword(rng, profile)
    symbols = list(sent)
    for j in range(repair):
        symbols[j] ^= 1
    for j in rng.sample(range(eta, profile.n), whole):
        symbols[j] ^= rng.randint(1, 255)
    sums = sums_of(symbols, [[magnitude] * BITS for _ in range(profile.n)])
    return Word(profile, eta, sums, thr, name=name, sent=sent)
