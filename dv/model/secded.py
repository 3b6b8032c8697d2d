"""Extended Hamming SECDED code of the table banks"""

LANE_WIDTH = 128


def hamming_bits(width):
    """Number of Hamming check bits for a lane of width data bits"""
    bits = 1
    while (1 << bits) < width + bits + 1:
        bits += 1
    return bits


def check_bits(width):
    return hamming_bits(width) + 1


def _data_positions(width):
    """Code word positions of the data bits, skipping the powers of two"""
    positions = []
    position = 3
    while len(positions) < width:
        if position & (position - 1):
            positions.append(position)
        position += 1
    return positions


def _parity(value):
    return bin(value).count("1") & 1


def encode(data, width):
    """Return the code word {overall parity, checks, data} of one lane"""
    if data >> width:
        raise ValueError(f"data {data:#x} does not fit {width} bits")

    # Check j is the parity of the data bits whose position has bit j set
    checks = 0
    for index, position in enumerate(_data_positions(width)):
        if (data >> index) & 1:
            checks ^= position

    hamming = hamming_bits(width)
    overall = _parity(data) ^ _parity(checks)
    return (overall << (width + hamming)) | (checks << width) | data


def decode(code, width):
    """Return (data, status) with status "clean", "corrected" or "double"""
    hamming = hamming_bits(width)
    positions = _data_positions(width)
    data = code & ((1 << width) - 1)
    checks = (code >> width) & ((1 << hamming) - 1)

    # Recompute the checks and the overall parity
    syndrome = checks
    for index, position in enumerate(positions):
        if (data >> index) & 1:
            syndrome ^= position
    odd = _parity(code & ((1 << (width + hamming + 1)) - 1))

    if not odd:
        return data, "clean" if syndrome == 0 else "double"
    if syndrome in positions:
        return data ^ (1 << positions.index(syndrome)), "corrected"
    if syndrome == 0 or syndrome & (syndrome - 1) == 0:
        return data, "corrected"
    return data, "double"


def lane_widths(width, lane_width=LANE_WIDTH):
    """Split a word into lanes that differ in width by at most one bit"""
    lanes = (width + lane_width - 1) // lane_width
    return [(width + lanes - 1 - lane) // lanes for lane in range(lanes)]


def code_width(width, lane_width=LANE_WIDTH):
    return sum(lane + check_bits(lane) for lane in lane_widths(width, lane_width))


def encode_word(data, width, lane_width=LANE_WIDTH):
    """Encode a bank word lane by lane, lane 0 in the low bits"""
    code = 0
    data_shift = 0
    code_shift = 0
    for lane in lane_widths(width, lane_width):
        lane_data = (data >> data_shift) & ((1 << lane) - 1)
        code |= encode(lane_data, lane) << code_shift
        data_shift += lane
        code_shift += lane + check_bits(lane)
    return code
