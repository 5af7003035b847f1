GF_BITS = 6
GF_ORDER = 63
FIELD_POLY = 0b1000011  # x^6 + x + 1
PAYLOAD_BITS = 51
CHECK_BITS = 12
WORD_BITS = 64
PARITY_BIT = 63


# FIELD, POLYNOMIAL BASIS
def gf_mul(a, b):
    product = 0
    for i in range(GF_BITS):
        if (b >> i) & 1:
            product ^= a << i
    for degree in range(2 * GF_BITS - 2, GF_BITS - 1, -1):
        if (product >> degree) & 1:
            product ^= FIELD_POLY << (degree - GF_BITS)
    return product


def gf_pow(a, e):
    result = 1
    for _ in range(e % GF_ORDER if a else e):
        result = gf_mul(result, a)
    return result


ALPHA_POW = [gf_pow(2, e) for e in range(GF_ORDER)]


# SHIFTED BASIS
# Bit c of a shifted-basis vector is the coefficient of x^(c-1). The vector of y is the
# polynomial-basis vector of x*y, and x^-1 = x^5 + 1.
def to_spb(poly):
    return gf_mul(poly, 2)


def from_spb(spb):
    return gf_mul(spb, ALPHA_POW[GF_ORDER - 1])


# MINIMAL POLYNOMIALS AND GENERATOR
def poly_mul2(a, b):
    product = 0
    i = 0
    while b >> i:
        if (b >> i) & 1:
            product ^= a << i
        i += 1
    return product


def minimal_poly(power):
    """Product of (x - alpha^e) over the cyclotomic coset of power, coefficients in GF(2^6)."""
    coset = []
    e = power % GF_ORDER
    while e not in coset:
        coset.append(e)
        e = 2 * e % GF_ORDER
    coeffs = [1]
    for e in coset:
        root = ALPHA_POW[e]
        shifted = [0] + coeffs
        scaled = [gf_mul(c, root) for c in coeffs] + [0]
        coeffs = [s ^ t for s, t in zip(shifted, scaled)]
    assert all(c in (0, 1) for c in coeffs)
    return sum(c << i for i, c in enumerate(coeffs))


GENERATOR = poly_mul2(minimal_poly(1), minimal_poly(3))


# WORD LAYOUT
def position_of_bit(bit):
    return bit + CHECK_BITS if bit < PAYLOAD_BITS else bit - PAYLOAD_BITS


def poly_mod(value, modulus):
    top = modulus.bit_length() - 1
    for degree in range(value.bit_length() - 1, top - 1, -1):
        if (value >> degree) & 1:
            value ^= modulus << (degree - top)
    return value


def encode(payload):
    check = poly_mod(payload << CHECK_BITS, GENERATOR)
    word = payload | (check << PAYLOAD_BITS)
    parity = bin(word).count("1") & 1
    return word | (parity << PARITY_BIT)


# SYNDROMES, POLYNOMIAL BASIS
def syndromes(word):
    s1 = s3 = 0
    for bit in range(GF_ORDER):
        if (word >> bit) & 1:
            p = position_of_bit(bit)
            s1 ^= ALPHA_POW[p]
            s3 ^= ALPHA_POW[3 * p % GF_ORDER]
    return s1, s3, bin(word).count("1") & 1


# REFERENCE DECODER
# Every pattern of up to two flipped bits is tabulated by its syndrome triple, and a word whose
# triple is not in the table is uncorrectable.
def _error_table():
    table = {}
    patterns = [0] + [1 << i for i in range(WORD_BITS)]
    patterns += [(1 << i) | (1 << j) for i in range(WORD_BITS) for j in range(i + 1, WORD_BITS)]
    for pattern in patterns:
        key = syndromes(pattern)
        assert key not in table
        table[key] = pattern
    return table


ERROR_TABLE = _error_table()


def decode(word):
    """Returns payload, corrected bit count, uncorrectable. Uncorrectable words pass as stored."""
    pattern = ERROR_TABLE.get(syndromes(word))
    payload_mask = (1 << PAYLOAD_BITS) - 1
    if pattern is None:
        return word & payload_mask, 0, True
    return (word ^ pattern) & payload_mask, bin(pattern).count("1"), False
