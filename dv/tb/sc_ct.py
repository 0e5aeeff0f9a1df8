from gen_top import (REG_CT_ADDR, REG_CT_COUNT, REG_CT_CTRL, REG_CT_DATA, REG_CTRL, REG_SQ_HEAD,
                     REG_SQ_SIZE, REG_SQ_TAIL, load_code, variant)
from grl_model import image
from sc_encode import encode_job, write_encodes

SQ_N = 7
CT_BANK = 1 << 16
CT_ADDR_MASK = 0x0001_1FFF
SPARE_WORD = 0x0002_0C05


def flip_now(sc, bank):
    """A flip with the ring empty takes effect at once."""
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, bank << 1, 0x3)
    sc.active = bank


def refused_write(sc, bank, index):
    """A refused CT_DATA write changes neither the word nor the index."""
    word = image.bank_words(sc.banks[bank])[index]
    address = (bank << 16) | index
    sc.apbw(REG_CT_ADDR, address)
    sc.apbw(REG_CT_DATA, ~word, 1)
    sc.apbr(REG_CT_ADDR, address, CT_ADDR_MASK)
    sc.apbr(REG_CT_DATA, word)


def accepted_write(sc, bank, index, value):
    """An accepted CT_DATA write advances the index and reads back."""
    address = (bank << 16) | index
    sc.apbw(REG_CT_ADDR, address)
    sc.apbw(REG_CT_DATA, value)
    sc.apbr(REG_CT_ADDR, address + 1, CT_ADDR_MASK)
    sc.apbw(REG_CT_ADDR, address)
    sc.apbr(REG_CT_DATA, value)


def flipped_at_size_write(sc):
    """Bank 1 is active and bank 0 idle as soon as the SQ_SIZE write has its response."""
    sc.apbr(REG_CT_CTRL, 0x2, 0x3)
    refused_write(sc, 1, 0)

    # word 2 of the unused record 7, put back so the image stays the model's
    index = image.RECORD_BASE + image.RECORD_WORDS * 7 + 2
    word = image.bank_words(sc.banks[0])[index]
    assert word != SPARE_WORD
    accepted_write(sc, 0, index, SPARE_WORD)
    accepted_write(sc, 0, index, word)


def abandoned(sc, count):
    """Reads left in the ring by an SQ_SIZE write, which are never fetched."""
    jobs = [sc.read_job("z256", [("ok",)], bank=sc.active) for _ in range(count)]
    for j in jobs:
        sc.never(j)
    sc.submit(jobs[0], jobs[-1])
    return jobs


def sc_flip_size(sc):
    """A flip pending when SQ_SIZE is written, at the same size and at a smaller one, and a flip
    pending over queued descriptors with no size write. Bank 0 holds the Z = 256 code at index 0
    and bank 1 a copy with other shifts, so a job of the wrong bank fails its comparison."""
    code_a = load_code("z256")
    code_b = variant(code_a, "z256")
    sc.setup({0: code_a})
    sc.load_bank(0, {0: code_a})
    flip_now(sc, 0)
    sc.load_bank(1, {0: code_b})

    # three reads at entries 0 to 2 left unfetched, then the ring cleared at its own size
    sc.note("flip pending across an SQ_SIZE write of the same size")
    sc.apbw(REG_CTRL, 0)
    sc.cmd("axi_mark")
    abandoned(sc, 3)
    sc.apbr(REG_SQ_TAIL, 3, 0xFFF)
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, 0x1, 0x3)
    sc.cmd("sq_size", SQ_N, 0)
    flipped_at_size_write(sc)
    sc.apbr(REG_SQ_HEAD, 0, 0xFFF)
    sc.apbr(REG_SQ_TAIL, 0, 0xFFF)
    sc.cmd("expect_axi", 0, 0, 0)
    sc.apbw(REG_CTRL, 1)
    first = sc.next_job
    for _ in range(5):
        sc.read_job("z256", [("ok",)], bank=1)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()
    sc.apbr(REG_CT_CTRL, 0x2, 0x3)
    sc.apbr(REG_CT_COUNT, 0)
    sc.apbr(REG_SQ_HEAD, 5, 0xFFF)
    flip_now(sc, 0)

    # without a size write the queued descriptors keep bank 0 and the later ones take bank 1
    sc.note("flip pending over queued descriptors")
    sc.apbw(REG_CTRL, 0)
    first = sc.next_job
    sc.read_job("z256", [("ok",)], bank=0)
    encode_job(sc, "z256", bank=0)
    sc.read_job("z256", [("ok",)], bank=0)
    sc.submit(first, sc.next_job - 1)
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, 0x1, 0x3)
    refused_write(sc, 1, 0)
    first = sc.next_job
    sc.read_job("z256", [("ok",)], bank=1)
    sc.read_job("z256", [("ok",)], bank=1)
    encode_job(sc, "z256", bank=1)
    sc.read_job("z256", [("ok",)], bank=1)
    sc.read_job("z256", [("ok",)], bank=1)
    sc.submit(first, sc.next_job - 1)
    sc.apbr(REG_CT_CTRL, 0x1, 0x3)
    sc.apbw(REG_CTRL, 1)
    sc.wait_all()
    sc.apbr(REG_CT_CTRL, 0x2, 0x3)
    sc.apbr(REG_SQ_HEAD, 13, 0xFFF)
    flip_now(sc, 0)

    # a ring of 4 entries, so the tail recorded at the flip lies outside it
    sc.note("flip pending across an SQ_SIZE write of another size")
    sc.apbw(REG_CTRL, 0)
    abandoned(sc, 3)
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, 0x1, 0x3)
    sc.cmd("sq_size", 2, 0)
    flipped_at_size_write(sc)
    sc.apbr(REG_SQ_SIZE, 2, 0xF)
    sc.apbr(REG_SQ_HEAD, 0, 0xFFF)
    sc.apbr(REG_SQ_TAIL, 0, 0xFFF)
    sc.apbw(REG_CTRL, 1)
    first = sc.next_job
    sc.read_job("z256", [("ok",)], bank=1)
    encode_job(sc, "z256", bank=1)
    sc.read_job("z256", [("ok",)], bank=1)
    sc.read_job("z256", [("ok",)], bank=1)
    sc.read_job("z256", [("ok",)], bank=1)
    sc.submit(first, first + 2)
    sc.submit(first + 3, first + 4)
    sc.wait_all()
    sc.apbr(REG_CT_CTRL, 0x2, 0x3)
    sc.apbr(REG_CT_COUNT, 0)
    sc.apbr(REG_SQ_HEAD, 1, 0xFFF)
    sc.active = 1
    write_encodes(sc)


def check_bank(sc, bank, words):
    """Every listed word of a bank reads back over the window."""
    sc.checks = getattr(sc, "checks", 0) + 1
    name = f"check{sc.checks}.txt"
    with open(sc.out / name, "w") as handle:
        for index in sorted(words):
            handle.write(f"{index:04x} {words[index]:08x}\n")
    sc.cmd("ctcheck", bank, name)


def sc_reset_ct(sc):
    """Reset falling around the CT_DATA write of a record word and of edge words of each list
    while firmware loads bank 1. Bank 0 must be active after each reset, every word of both banks
    other than the one being written must read back, and a job of bank 0 must match the model."""
    code = load_code("z256")
    sc.setup({0: code})
    sc.load_bank(0, {0: code})
    flip_now(sc, 0)
    kept = image.bank_words({0: code})
    loaded = dict(kept)
    source = image.bank_words({0: load_code("default"), 2: load_code("shortened")})

    # offsets count from the edge that sees pready, four edges after the setup phase, so -4 to -1
    # cut the write before pready, 0 resets in the accepting cycle and 1 on come after it
    for target, offsets in ((0x0017, (-4, -2, -1, 0, 1, 3)), (0x10D5, (-1, 0, 1)),
                            (0x18AB, (0, 2))):
        assert source[target] not in (loaded.get(target), kept[0])
        for offset in offsets:
            sc.note(f"reset {offset} cycles from the pready of a CT_DATA write at {target:#06x}")
            sc.apbw(REG_CT_ADDR, CT_BANK | (target - 2))
            sc.apbw(REG_CT_DATA, source[target - 2])
            sc.cmd("ct_reset_write", offset & 0xFFFF_FFFF, source[target - 1], source[target])
            loaded[target - 2] = source[target - 2]
            loaded[target - 1] = source[target - 1]
            # a write whose transfer ended before the reset is kept, one cut by it may be lost
            if offset > 0:
                loaded[target] = source[target]
            else:
                loaded.pop(target, None)

            sc.apbr(REG_CT_CTRL, 0, 0x3)
            sc.apbr(REG_CT_ADDR, 0)
            check_bank(sc, 0, kept)
            check_bank(sc, 1, loaded)
            sc.rings(SQ_N, SQ_N)
            sc.cmd("irq_mode", 1)
            sc.apbw(REG_CTRL, 1)
            job = sc.read_job("z256", [("ok",)], bank=0)
            sc.submit(job)
            sc.wait_all()
    sc.cmd("expect_ct_resets", 4, 3, 4)


CT_SCENARIOS = {
    "flip_size": sc_flip_size,
    "reset_ct": sc_reset_ct,
}
