# Superframe layout, training sequence and constellation maps
import numpy as np

BLOCKS = 64
LFSR_SEED_X = 0x02E3
LFSR_SEED_Y = 0x0FBB

QPSK = "qpsk"
QAM16 = "16qam"


def bits_per_symbol(mode):
    return 2 if mode == QPSK else 4


def lfsr_bits(seed, count):
    """Bits of x^15 + x^14 + 1, each new bit shifted in at the bottom."""
    state = seed & 0x7FFF
    out = np.zeros(count, dtype=np.uint8)
    for index in range(count):
        bit = ((state >> 14) ^ (state >> 13)) & 1
        state = ((state << 1) | bit) & 0x7FFF
        out[index] = bit
    return out


def qpsk_map(bits):
    """Bit 0 gives the I sign and bit 1 the Q sign, with 0 mapped to +1."""
    bits = np.asarray(bits).reshape(-1, 2)
    return (1.0 - 2.0 * bits[:, 0]) + 1j * (1.0 - 2.0 * bits[:, 1])


def qam16_map(bits):
    """Bits 0 and 2 give the I and Q signs, bits 1 and 3 pick the inner (1) or outer (0) level."""
    bits = np.asarray(bits).reshape(-1, 4)
    level_i = np.where(bits[:, 1] == 1, 1.0, 3.0)
    level_q = np.where(bits[:, 3] == 1, 1.0, 3.0)
    return (1.0 - 2.0 * bits[:, 0]) * level_i + 1j * (1.0 - 2.0 * bits[:, 2]) * level_q


def symbol_map(mode, bits):
    return qpsk_map(bits) if mode == QPSK else qam16_map(bits)


def qpsk_demap(symbols):
    bits = np.zeros((len(symbols), 2), dtype=np.uint8)
    bits[:, 0] = symbols.real < 0
    bits[:, 1] = symbols.imag < 0
    return bits


def qam16_demap(symbols):
    bits = np.zeros((len(symbols), 4), dtype=np.uint8)
    bits[:, 0] = symbols.real < 0
    bits[:, 1] = np.abs(symbols.real) < 2.0
    bits[:, 2] = symbols.imag < 0
    bits[:, 3] = np.abs(symbols.imag) < 2.0
    return bits


def symbol_demap(mode, symbols):
    return qpsk_demap(symbols) if mode == QPSK else qam16_demap(symbols)


def mean_energy(mode):
    return 2.0 if mode == QPSK else 10.0


class Superframe:
    """Known symbols of one superframe for a given NSYM (symbols per block)."""

    def __init__(self, nsym):
        self.nsym = nsym
        self.length = BLOCKS * nsym
        self.data_per_block = nsym - 1
        self.data_per_superframe = (BLOCKS - 1) * (nsym - 1)
        count = 2 * nsym + 2 * (BLOCKS - 1)
        self.known = {}
        for pol, seed in (("x", LFSR_SEED_X), ("y", LFSR_SEED_Y)):
            bits = lfsr_bits(seed, count)
            symbols = qpsk_map(bits)
            self.known[pol] = {"header": symbols[:nsym], "pilots": symbols[nsym:]}

        # Symbol positions of pilots and data inside a superframe
        self.pilot_index = np.arange(1, BLOCKS) * nsym
        data = []
        for block in range(1, BLOCKS):
            data.extend(range(block * nsym + 1, (block + 1) * nsym))
        self.data_index = np.array(data)

    def assemble(self, pol, payload_symbols):
        """One superframe of symbols from (BLOCKS - 1) * (nsym - 1) payload symbols."""
        frame = np.zeros(self.length, dtype=complex)
        frame[: self.nsym] = self.known[pol]["header"]
        frame[self.pilot_index] = self.known[pol]["pilots"]
        frame[self.data_index] = payload_symbols
        return frame
