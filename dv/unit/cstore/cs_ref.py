import zlib

import galois

PAYLOAD_BITS = 51
CHECK_BITS = 12
PARITY_BIT = 63

FIELD = galois.GF(2**6, irreducible_poly="x^6 + x + 1")
CODE = galois.BCH(63, 51, extension_field=FIELD)


# The galois codeword runs from the highest degree down. Degrees 12 to 62 hold the payload,
# most significant bit first, and degrees 0 to 11 the check bits.
def encode_all(payloads):
    messages = galois.GF2([[(p >> (PAYLOAD_BITS - 1 - i)) & 1 for i in range(PAYLOAD_BITS)]
                           for p in payloads])
    words = []
    for vector in CODE.encode(messages):
        word = 0
        for i, bit in enumerate(vector):
            degree = 62 - i
            position = degree - CHECK_BITS if degree >= CHECK_BITS else degree + PAYLOAD_BITS
            word |= int(bit) << position
        parity = bin(word).count("1") & 1
        words.append(word | (parity << PARITY_BIT))
    return words


def set_crc(payloads):
    return zlib.crc32(b"".join(p.to_bytes(8, "little") for p in payloads)) & 0xFFFFFFFF
