from .code import Code

CODES_PER_BANK = 8
RECORD_WORDS = 8
RECORD_BASE = 0x0000
LAYER_BASE = 0x1000
COLUMN_BASE = 0x1800
LIST_STRIDE = 256


def record_words(code: Code) -> list:
    words = [0] * RECORD_WORDS
    words[0] = (int(code.valid)
                | (int(code.z == 2 * code.half) << 1)
                | (code.m << 4)
                | (code.nb << 8)
                | ((code.shorten // code.half) << 16)
                | (code.mid << 24))
    words[1] = len(code.edges_col) | (code.a << 16)
    words[2] = code.soft_iter | (code.hard_iter << 8) | (code.chan_weight << 16)
    for i, offset in enumerate(code.offsets):
        words[3 + i // 8] |= offset << (4 * (i % 8))
    words[5] = code.bounds[0] | (code.bounds[1] << 16)
    words[6] = code.bounds[2]
    for b, (weight2, weight3, weight4) in enumerate(code.thresholds):
        words[7] |= (weight3 << (4 * b)) | (weight2 << (16 + 4 * b))
        words[6] |= weight4 << (16 + 4 * b)
    return words


def edge_word(row, col, shift, last) -> int:
    return shift | (col << 9) | (row << 16) | (int(last) << 19)


def layer_words(code: Code) -> list:
    return [edge_word(r, c, s, last) for (r, c, s), last in zip(code.edges_layer, code.layer_last())]


def column_words(code: Code) -> list:
    return [edge_word(r, c, s, last) for (r, c, s), last in zip(code.edges_col, code.col_last())]


def bank_words(codes: dict) -> dict:
    """Image word index to 32-bit word for one bank."""
    image = {}
    for index in range(CODES_PER_BANK):
        code = codes.get(index)
        words = record_words(code) if code is not None else [0] * RECORD_WORDS
        for w, word in enumerate(words):
            image[RECORD_BASE + RECORD_WORDS * index + w] = word
        if code is None:
            continue
        for e, word in enumerate(layer_words(code)):
            image[LAYER_BASE + LIST_STRIDE * index + e] = word
        for e, word in enumerate(column_words(code)):
            image[COLUMN_BASE + LIST_STRIDE * index + e] = word
    return image


def decode_edge(word):
    return (word >> 16) & 0x7, (word >> 9) & 0x7F, word & 0x1FF, bool((word >> 19) & 1)


def decode_record(words, half=256) -> dict:
    fields = {
        "valid": bool(words[0] & 1),
        "z": 2 * half if (words[0] >> 1) & 1 else half,
        "m": (words[0] >> 4) & 0xF,
        "nb": (words[0] >> 8) & 0x7F,
        "shorten": ((words[0] >> 16) & 0xFF) * half,
        "mid": (words[0] >> 24) & 0x7,
        "edges": words[1] & 0x1FF,
        "a": (words[1] >> 16) & 0x1FF,
        "soft_iter": words[2] & 0xFF,
        "hard_iter": (words[2] >> 8) & 0xFF,
        "chan_weight": (words[2] >> 16) & 0x3,
        "offsets": [(words[3 + i // 8] >> (4 * (i % 8))) & 0x7 for i in range(16)],
        "bounds": [words[5] & 0x1FFF, (words[5] >> 16) & 0x1FFF, words[6] & 0x1FFF],
        "thresholds": [[(words[7] >> (16 + 4 * b)) & 0xF, (words[7] >> (4 * b)) & 0xF,
                        (words[6] >> (16 + 4 * b)) & 0xF] for b in range(4)],
    }
    return fields


def code_from_bank(image: dict, index: int, name="", half=256) -> Code:
    """Rebuild code index of a bank image."""
    rec = decode_record([image.get(RECORD_BASE + RECORD_WORDS * index + w, 0)
                         for w in range(RECORD_WORDS)], half)
    edges = rec.pop("edges")
    lists = []
    for base in (LAYER_BASE, COLUMN_BASE):
        lists.append([decode_edge(image[base + LIST_STRIDE * index + e])[:3] for e in range(edges)])
    code = Code(name=name, edges_layer=lists[0], edges_col=lists[1], half=half, **rec)
    return code
