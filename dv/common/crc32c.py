# CRC-32C and the key hash

POLY_REFLECTED = 0x82F63B78
KEY_FIELD_BYTES = 32


def crc32c_bitwise(data, crc=0xFFFFFFFF):
    """CRC-32C one bit at a time, straight from the definition."""
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (POLY_REFLECTED if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def _build_table():
    table = []
    for index in range(256):
        crc = index
        for _ in range(8):
            crc = (crc >> 1) ^ (POLY_REFLECTED if crc & 1 else 0)
        table.append(crc)
    return table


_TABLE = _build_table()


def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc = (crc >> 8) ^ _TABLE[(crc ^ byte) & 0xFF]
    return crc ^ 0xFFFFFFFF


def key_field(key):
    key = bytes(key)
    if not 1 <= len(key) <= KEY_FIELD_BYTES:
        raise ValueError(f"key length {len(key)} outside 1..32")
    return key + bytes(KEY_FIELD_BYTES - len(key))


def key_hash(key):
    return crc32c(key_field(key) + bytes([len(key)]))


def bucket_index(key, geom):
    return key_hash(key) & ((1 << geom) - 1)


def signature(key):
    return key_hash(key) >> 16


def colliding_key(key, geom, rng, same_full_hash=False):
    """Make a key of the same length with the same bucket and signature.

    CRC-32C is affine over GF(2), so the difference of two equal-length
    messages maps linearly to the difference of their hashes. The solve keeps
    hash bits 31:16 and geom-1:0 and, unless same_full_hash, changes at least
    one of the bits between them, so the two keys share bucket and signature
    but not the conflict entry.
    """
    key = bytes(key)
    base = key_hash(key)
    length = len(key)
    columns = []
    for bit in range(8 * length):
        flipped = bytearray(key)
        flipped[bit // 8] ^= 1 << (bit % 8)
        columns.append(key_hash(bytes(flipped)) ^ base)
    keep = 0xFFFF0000 | ((1 << geom) - 1) if not same_full_hash else 0xFFFFFFFF
    free = 0xFFFFFFFF & ~keep

    # Gaussian elimination on the kept bits, tracking input combinations
    rows = [(columns[i] & keep, 1 << i, columns[i]) for i in range(len(columns))]
    pivots = []
    nullspace = []
    for value, combo, full in rows:
        for pivot_bit, pvalue, pcombo, pfull in pivots:
            if value & pivot_bit:
                value ^= pvalue
                combo ^= pcombo
                full ^= pfull
        if value:
            pivots.append((value & -value, value, combo, full))
        else:
            nullspace.append((combo, full))
    rng.shuffle(nullspace)
    for combo, full in nullspace:
        if same_full_hash or full & free:
            candidate = bytearray(key)
            for bit in range(8 * length):
                if combo >> bit & 1:
                    candidate[bit // 8] ^= 1 << (bit % 8)
            candidate = bytes(candidate)
            if candidate != key:
                return candidate
    raise ValueError("no colliding key found")
