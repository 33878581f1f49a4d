LINE_BITS = 256
CHECK_BITS = 32
WORD_BITS = 64
WORD_CHECK_BITS = 8
BANK_DEPTH = 256
WEIGHT_BANKS = 18
KV_BANKS = 5
PAGES_PER_BANK = 8
PAGE_LINES = 32
DATA_MASK = (1 << LINE_BITS) - 1
CHECK_MASK = (1 << CHECK_BITS) - 1


def word_bit(word, bit):
    """Position in the 288-bit line of data bit `bit` (0..63) of word `word`."""
    return WORD_BITS * word + bit


def check_bit(word, bit):
    """Position in the 288-bit line of check bit `bit` (0..7) of word `word`."""
    return LINE_BITS + WORD_CHECK_BITS * word + bit


def flip_masks(positions):
    """Split positions in the 288-bit line into (data mask, check mask)."""
    data = 0
    check = 0
    for position in positions:
        if position < LINE_BITS:
            data |= 1 << position
        else:
            check |= 1 << (position - LINE_BITS)
    return data, check


def kv_row(page, line):
    return (page % PAGES_PER_BANK) * PAGE_LINES + line


def kv_line_of(head, slot):
    return head * 8 + slot // 2


def slot_words(slot):
    """Words of a line that hold a slot: 0,1 for an even slot, 2,3 for an odd one."""
    return (0, 1) if slot % 2 == 0 else (2, 3)


class RamAccess:
    def __init__(self, dut):
        self.dut = dut

    # WEIGHTS
    def _weight_ram(self, line):
        bank = self.dut.u_wmem.g_bank[line // BANK_DEPTH].u_ram
        return bank.u_data.mem[line % BANK_DEPTH], bank.u_check.mem[line % BANK_DEPTH]

    def read_weight(self, line):
        data, check = self._weight_ram(line)
        return data.value.to_unsigned(), check.value.to_unsigned()

    def write_weight(self, line, data, check):
        data_handle, check_handle = self._weight_ram(line)
        data_handle.value = data & DATA_MASK
        check_handle.value = check & CHECK_MASK

    def flip_weight(self, line, positions):
        data, check = self.read_weight(line)
        data_mask, check_mask = flip_masks(positions)
        self.write_weight(line, data ^ data_mask, check ^ check_mask)
        return data_mask, check_mask

    # KV CACHE
    def _kv_ram(self, half, page, line):
        banks = self.dut.u_kvpage.g_kbank if half == "k" else self.dut.u_kvpage.g_vbank
        bank = banks[page // PAGES_PER_BANK].u_ram
        row = kv_row(page, line)
        return bank.u_data.mem[row], bank.u_check.mem[row]

    def read_kv(self, half, page, line):
        data, check = self._kv_ram(half, page, line)
        return data.value.to_unsigned(), check.value.to_unsigned()

    def write_kv(self, half, page, line, data, check):
        data_handle, check_handle = self._kv_ram(half, page, line)
        data_handle.value = data & DATA_MASK
        check_handle.value = check & CHECK_MASK

    def flip_kv(self, half, page, line, positions):
        data, check = self.read_kv(half, page, line)
        data_mask, check_mask = flip_masks(positions)
        self.write_kv(half, page, line, data ^ data_mask, check ^ check_mask)
        return data_mask, check_mask
