"""Base conversion accumulated one source limb at a time, against the model's conversion."""
import itertools
import math
import random
import subprocess

import pytest

TABLE_SIZE = 64
MAX_SOURCES = 32
WORD_BITS = 36
COEFFS = 16


def is_prime(n):
    bases = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37)
    if n < 2:
        return False
    for p in bases:
        if n % p == 0:
            return n == p
    d, r = n - 1, 0
    while d % 2 == 0:
        d //= 2
        r += 1
    for a in bases:
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(r - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def prime_table(count):
    primes, m = [], 1
    while len(primes) < count:
        q = (1 << 36) + 1 - m * (1 << 17)
        if is_prime(q):
            primes.append(q)
        m += 1
    return primes


PRIMES = prime_table(TABLE_SIZE)


def barrett(x, q):
    """Barrett reduction as specified, asserting that the estimate leaves r below 3q."""
    mu = (1 << 72) // q
    r = x - (((x >> 35) * mu) >> 37) * q
    assert 0 <= r < 3 * q, (x, q)
    while r >= q:
        r -= q
    return r


def is_above_half(v, s):
    """Whether the canonical residue v of s centres to v - s."""
    return v > (s - 1) // 2


def bump(stats, key, value):
    stats[key] = max(stats.get(key, value), value)


class Conversion:
    def __init__(self, sources, multipliers, target):
        assert target not in sources and len(sources) <= MAX_SOURCES
        self.sources = list(sources)
        self.multipliers = dict(zip(sources, multipliers))
        self.target = target
        self.product = math.prod(sources)
        self.product_mod = self.product % target
        self.hat = {s: (self.product // s) % target for s in sources}

    def lanes(self, source, x):
        return x * self.multipliers[source] % source


def definition(conv, column):
    total = 0
    for s in conv.sources:
        v = conv.lanes(s, column[s])
        centred = v - s if is_above_half(v, s) else v
        total += centred * (conv.product // s)
    return total % conv.target


# Exact splits

def split_words(conv, column, order, stats):
    """Partial sum and centring sum both kept as canonical words of the target."""
    t = conv.target
    partial = centring = 0
    for s in order:
        v = conv.lanes(s, column[s])
        operand = partial + (v % t) * conv.hat[s]
        bump(stats, "operand_over_square", operand - t * t)
        partial = barrett(operand, t)
        if is_above_half(v, s):
            centring = (centring + conv.product_mod) % t
    return (partial - centring) % t


def split_count(conv, column, order, stats):
    """Centring term kept as the count of sources above half."""
    t = conv.target
    partial = count = 0
    for s in order:
        v = conv.lanes(s, column[s])
        partial = barrett(partial + (v % t) * conv.hat[s], t)
        count += is_above_half(v, s)
    bump(stats, "count", count)
    return (partial - barrett(count * conv.product_mod, t)) % t


def split_folded(conv, column, order, stats):
    """Centred representative folded into one partial sum."""
    t = conv.target
    partial = 0
    for s in order:
        v = conv.lanes(s, column[s])
        term = (v - s if is_above_half(v, s) else v) % t
        partial = barrett(partial + term * conv.hat[s], t)
    return partial


def split_unreduced_source(conv, column, order, stats):
    """v_i not reduced modulo the target before the multiply-add."""
    t = conv.target
    partial = centring = 0
    for s in order:
        v = conv.lanes(s, column[s])
        operand = partial + v * conv.hat[s]
        bump(stats, "raw_operand", operand)
        bump(stats, "raw_over_square", operand - t * t)
        partial = barrett(operand, t)
        if is_above_half(v, s):
            centring = (centring + conv.product_mod) % t
    return (partial - centring) % t


def split_wide(conv, column, order, stats):
    """Unreduced integer partial sums, reduced once at the end."""
    t = conv.target
    partial = centring = 0
    for s in order:
        v = conv.lanes(s, column[s])
        partial += (v % t) * conv.hat[s]
        if is_above_half(v, s):
            centring += conv.product_mod
    bump(stats, "wide_partial", partial)
    bump(stats, "wide_centring", centring)
    return (partial - centring) % t


EXACT_SPLITS = [split_words, split_count, split_folded, split_unreduced_source, split_wide]


# Splits that break exactness

def split_count_five_bits(conv, column, order, stats):
    t = conv.target
    partial = count = 0
    for s in order:
        v = conv.lanes(s, column[s])
        partial = barrett(partial + (v % t) * conv.hat[s], t)
        count = (count + is_above_half(v, s)) % 32
    return (partial - count * conv.product_mod) % t


def split_centring_in_one_word(conv, column, order, stats):
    """Unreduced centring sum stored in a 36-bit word."""
    t = conv.target
    partial = centring = 0
    for s in order:
        v = conv.lanes(s, column[s])
        partial = barrett(partial + (v % t) * conv.hat[s], t)
        if is_above_half(v, s):
            centring = (centring + conv.product_mod) % (1 << WORD_BITS)
    return (partial - centring) % t


def split_constants_by_position(conv, column, order, stats):
    """Table constants taken by arrival count rather than by source."""
    t = conv.target
    partial = centring = 0
    for position, s in enumerate(order):
        v = conv.lanes(s, column[s])
        partial = barrett(partial + (v % t) * conv.hat[conv.sources[position]], t)
        if is_above_half(v, s):
            centring = (centring + conv.product_mod) % t
    return (partial - centring) % t


# Cases

def inverse_multipliers(sources):
    product = math.prod(sources)
    return [pow(product // s % s, -1, s) for s in sources]


def columns(conv, rng):
    """Edge coefficients first, then random ones; each column maps a source to its residue."""
    def from_v(pick):
        return {s: pick(s) * pow(conv.multipliers[s], -1, s) % s for s in conv.sources}

    half_first = set(conv.sources[: (len(conv.sources) + 1) // 2])
    out = [
        {s: 0 for s in conv.sources},
        {s: s - 1 for s in conv.sources},
        from_v(lambda s: (s - 1) // 2),
        from_v(lambda s: (s + 1) // 2),
        from_v(lambda s: s - 1),
        from_v(lambda s: 1),
        from_v(lambda s: (s - 1) // 2 if conv.sources.index(s) % 2 else (s + 1) // 2),
        {s: s - 1 if s in half_first else 0 for s in conv.sources},
    ]
    while len(out) < COEFFS:
        out.append({s: rng.randrange(s) for s in conv.sources})
    return out


def orders(conv, rng):
    table = list(conv.sources)
    if len(table) <= 4:
        return [list(p) for p in itertools.permutations(table)]
    shuffled = [rng.sample(table, len(table)) for _ in range(2)]
    return [table, table[::-1]] + shuffled


def build_cases():
    rng = random.Random(36)
    cases = {}

    def add(name, sources, multipliers, target):
        conv = Conversion(sources, multipliers, target)
        cases[name] = (conv, columns(conv, rng), orders(conv, rng))

    # rescale form, one source and multiplier 1
    for level in (1, 11, 31):
        for target in (0, level - 1):
            add(f"rescale-q{level}-to-q{target}", [PRIMES[level]], [1], PRIMES[target])
    add("one-source-smallest-to-largest", [PRIMES[63]], [rng.randrange(1, PRIMES[63])], PRIMES[0])
    add("one-source-largest-to-smallest", [PRIMES[0]], [rng.randrange(1, PRIMES[0])], PRIMES[63])

    # 32 sources from each end of the table
    largest = PRIMES[:32]
    for target in (32, 63):
        add(f"largest-32-to-p{target}", largest, inverse_multipliers(largest), PRIMES[target])
    smallest = PRIMES[32:]
    for target in (0, 31):
        add(f"smallest-32-to-q{target}", smallest, inverse_multipliers(smallest), PRIMES[target])

    # ModUp digits at L = 31, k = 12, dnum 3, at the top level and one below (short digit)
    special = PRIMES[32:44]
    for level in (31, 30):
        alpha = 11
        for first in range(0, level + 1, alpha):
            digit = PRIMES[first:min(first + alpha, level + 1)]
            outside = [q for q in PRIMES[: level + 1] if q not in digit]
            for target in (outside[0], outside[-1], special[0], special[-1]):
                add(f"modup-l{level}-d{first // alpha}-to-{PRIMES.index(target)}", digit,
                    inverse_multipliers(digit), target)

    # ModDown from 4 and from 32 special primes
    for k, q_count in ((4, 12), (32, 32)):
        sp = PRIMES[q_count:q_count + k]
        for target in (0, q_count - 1):
            add(f"moddown-k{k}-to-q{target}", sp, inverse_multipliers(sp), PRIMES[target])

    # random subsets, targets and multipliers
    for index in range(12):
        size = rng.choice([1, 2, 3, 5, 8, 17, 31, 32, rng.randint(1, 32)])
        chosen = rng.sample(range(TABLE_SIZE), size + 1)
        sources = [PRIMES[i] for i in chosen[:-1]]
        add(f"random-{index}-s{size}", sources, [rng.randrange(1, s) for s in sources],
            PRIMES[chosen[-1]])
    return cases


CASES = build_cases()


@pytest.fixture(scope="module")
def model(model_bin):
    text = [str(len(CASES))]
    for conv, cols, _ in CASES.values():
        text.append(f"{len(conv.sources)} {len(cols)} {conv.target}")
        text.append(" ".join(str(s) for s in conv.sources))
        text.append(" ".join(str(conv.multipliers[s]) for s in conv.sources))
        for s in conv.sources:
            text.append(" ".join(str(col[s]) for col in cols))
    run = subprocess.run([str(model_bin), "bconv"], input="\n".join(text) + "\n",
                         capture_output=True, text=True)
    assert run.returncode == 0, run.stderr
    lines = run.stdout.splitlines()
    assert len(lines) == len(CASES)
    out = {}
    for name, line in zip(CASES, lines):
        out[name] = [int(v) for v in line.split()]
        assert len(out[name]) == len(CASES[name][1])
    return out


def run_split(split, name, order, stats):
    conv, cols, _ = CASES[name]
    return [split(conv, col, order, stats) for col in cols]


def test_prime_table_is_the_models(model_bin):
    run = subprocess.run([str(model_bin), "primes", str(TABLE_SIZE)], capture_output=True,
                         text=True, check=True)
    assert [int(v) for v in run.stdout.split()] == PRIMES
    assert all((1 << 35) < q < (1 << 36) and q % (1 << 17) == 1 for q in PRIMES)


@pytest.mark.parametrize("name", list(CASES))
def test_accumulated_equals_model(model, name):
    conv, cols, case_orders = CASES[name]
    assert [definition(conv, col) for col in cols] == model[name]
    for order in case_orders:
        for split in EXACT_SPLITS:
            assert run_split(split, name, order, {}) == model[name], (split.__name__, order)


def test_accumulator_widths():
    stats = {}
    for name, (_, _, case_orders) in CASES.items():
        for split in EXACT_SPLITS:
            run_split(split, name, case_orders[-1], stats)
    largest = PRIMES[0]

    # per-step multiply-add stays inside the specification's Barrett window x < t^2
    assert stats["operand_over_square"] < 0

    # without [v_i]_t the operand leaves that window, but stays below 2^72
    assert stats["raw_over_square"] > 0
    assert stats["raw_operand"] < (1 << 72)
    assert (largest - 1) * (1 << 36) < (1 << 72)

    # unreduced sums and the count
    assert stats["count"] == MAX_SOURCES
    assert stats["wide_partial"] <= MAX_SOURCES * (largest - 1) ** 2
    assert (MAX_SOURCES * (largest - 1) ** 2).bit_length() == 77
    assert stats["wide_centring"] <= MAX_SOURCES * (largest - 1)
    assert (MAX_SOURCES * (largest - 1)).bit_length() == 41
    assert stats["wide_centring"].bit_length() > WORD_BITS
    assert MAX_SOURCES.bit_length() == 6


def mismatches(model, split, name, order):
    got = run_split(split, name, order, {})
    return [k for k, (a, b) in enumerate(zip(got, model[name])) if a != b]


def above_half(conv, col):
    return [s for s in conv.sources if is_above_half(conv.lanes(s, col[s]), s)]


def test_five_bit_count_fails_with_32_sources_above_half(model):
    name = "largest-32-to-p32"
    conv, cols, _ = CASES[name]
    full = [k for k, col in enumerate(cols) if len(above_half(conv, col)) == 32]
    assert {3, 4} <= set(full)
    assert mismatches(model, split_count_five_bits, name, conv.sources) == full


def test_centring_sum_must_be_reduced_to_fit_a_word(model):
    name = "largest-32-to-p32"
    conv, cols, _ = CASES[name]
    wide = [k for k, col in enumerate(cols)
            if len(above_half(conv, col)) * conv.product_mod >= 1 << WORD_BITS]
    assert wide
    assert mismatches(model, split_centring_in_one_word, name, conv.sources) == wide


def test_constants_follow_the_source_not_the_arrival_count(model):
    name = "largest-32-to-p32"
    conv = CASES[name][0]
    assert mismatches(model, split_constants_by_position, name, conv.sources) == []
    assert len(mismatches(model, split_constants_by_position, name, conv.sources[::-1])) > 1


@pytest.mark.parametrize("t", [PRIMES[0], PRIMES[TABLE_SIZE - 1]])
def test_barrett_exact_below_2_72(t):
    rng = random.Random(t)
    edges = [0, t - 1, t, t * t - 1, (PRIMES[0] - 1) * (t - 1) + t - 1, (1 << 72) - 1]
    for x in edges + [rng.randrange(1 << 72) for _ in range(2000)]:
        assert barrett(x, t) == x % t
