Framing
=======

Each polarization carries its own superframe of 64 blocks, and the transmitter starts the X and
Y superframes on the same symbol. A block is one symbol vector long, ``NSYM = NS/2`` symbols, so
the product superframe is 4,096 symbols. Block 0 is the training header and holds ``NSYM`` known
QPSK symbols. Blocks 1 to 63 each begin with one known QPSK pilot (symbol 0 of the block) and
carry ``NSYM-1`` data symbols after it.

========= ================= ===================================
Block     Symbol 0          Symbols 1 to NSYM-1
========= ================= ===================================
0         header symbol 0   header symbols 1 to NSYM-1
1 to 63   pilot of block    user data (QPSK or 16QAM)
========= ================= ===================================

At ``NS = 128`` this gives 64 header symbols, 63 pilots and 63 x 63 = 3,969 data symbols per
polarization and superframe. At ``NS = 8`` a block is 4 symbols, the header is 4 symbols and each
data block carries 3 data symbols.

Known symbols
-------------

The header and the pilots come from a 15-bit Fibonacci LFSR with the polynomial
``x^15 + x^14 + 1``. The register ``s`` is loaded at the start of every superframe with the seed
of its polarization, ``TG_LFSR_SEED_X = 15'h0001`` for X and ``TG_LFSR_SEED_Y = 15'h7ACE`` for Y.
Each step computes ``b = s[14] ^ s[13]``, shifts ``s = {s[13:0], b}`` and outputs ``b``. The
sequence has the full period of 32,767 steps.

A known QPSK symbol takes two successive output bits, ``b0`` first and ``b1`` second. The header
uses the first ``2*NSYM`` bits of the superframe, symbol by symbol, and the pilots of blocks 1 to
63 then take two bits each in block order. A superframe therefore uses ``2*NSYM + 126`` LFSR bits
per polarization (254 at ``NS = 128``).

The first 16 output bits of each polarization are:

======== ======================================== =====================================
Seed     Bits b0 b1 of symbols 0 to 7             Symbols 0 to 7 (sign of I, sign of Q)
======== ======================================== =====================================
15'h0001 00 00 00 00 00 00 01 10                  ++ ++ ++ ++ ++ ++ +- -+
15'h7ACE 00 01 11 10 10 10 01 00                  ++ +- -- -+ -+ -+ +- ++
======== ======================================== =====================================

At ``NS = 8`` these are the four header symbols and the pilots of blocks 1 to 4. At ``NS = 128``
they are header symbols 0 to 7. Note that the X sequence starts with thirteen zeros, so the X
header opens with six identical symbols.

Constellations
--------------

The Gray map gives each bit the sign of one component, with bit 0 mapped to ``+`` and bit 1 to
``-``. The levels are those of the equalizer output.

========= =========================================================== ===========
Mode      Symbol                                                      Level
========= =========================================================== ===========
QPSK      ``I = s(b0) A``, ``Q = s(b1) A``                            ``A = 512``
16QAM     ``I = s(b0) (b1 ? 1 : 3) a``, ``Q = s(b2) (b3 ? 1 : 3) a``  ``a = 229``
========= =========================================================== ===========

Here ``s(0) = +1`` and ``s(1) = -1``. ``cfg_mode = 0`` selects QPSK and ``cfg_mode = 1`` selects
16QAM. The header and the pilots are QPSK symbols in both modes. In 16QAM they are the four inner
points ``(s(b0) a, s(b1) a)``, so they are points of the constellation and the blind phase search
of tg_cpr takes them like any data symbol. A known symbol off the grid pulls the test windows that
hold it. With the known symbols at level ``A`` instead (on the middle ring at 45 degrees), the
double-precision model of the clean 16QAM channel at ``NS = 8`` read 3.8 dB lower
(``make top-test NS=8 TEST=qam16_clean``). The data bits are the user's, and the testbenches
fill them from a PRBS. The payloads of X and Y must be independent, as the FEC's scrambled output
is. Correlated payloads look like a source loss.

For the quadrant arithmetic of the frame unit a QPSK point is also given a quadrant number that
counts counterclockwise: ``q = {b1, b0 ^ b1}``, so ``++`` is 0, ``-+`` is 1, ``--`` is 2 and
``+-`` is 3. Multiplying a symbol by ``j`` adds 1 to ``q`` modulo 4, and conjugating it maps
``q`` to ``3 - q``.

Soft bits
---------

An LLR is ``log P(b=0) / P(b=1)``, so a positive LLR stands for bit 0. It is a 4-bit two's
complement number saturated to the range -7 to +7 (the code -8 is never sent).

Output beat
-----------

One beat leaves per data block, so there are 63 beats per superframe and the header produces no
beat. A beat holds the ``NSYM-1`` data symbols of the block for both polarizations. Data symbol
``s`` (block symbol ``s+1``, ``s = 0..NSYM-2``) of X sits at ``tdata[s*32 +: 16]`` and that of Y
at ``tdata[s*32+16 +: 16]``. Inside each 16-bit field the LLRs are placed as follows.

======== ======= ====================== =====================
Bits     LLR     16QAM meaning          QPSK meaning
======== ======= ====================== =====================
[3:0]    b0      sign of I              sign of I
[7:4]    b1      inner or outer I       sign of Q
[11:8]   b2      sign of Q              zero, byte not kept
[15:12]  b3      inner or outer Q       zero, byte not kept
======== ======= ====================== =====================

In QPSK the bytes that hold ``b2`` and ``b3`` (bytes ``4s+1`` and ``4s+3``) are zero and their
``tkeep`` bits are clear. Every other ``tkeep`` bit is set. ``tlast`` is set on the beat of block
63, and ``tuser`` is the suspect flag, which the FEC treats as an erasure of the whole beat. At
``NS = 128`` a beat is 2,016 bits of ``tdata`` and 252 bits of ``tkeep``.

Reference model
---------------

The short Python function below is the reference for the known symbols. Both unit testbenches
use an implementation of it.

.. code-block:: python

   def known_bits(seed, nsym):
       s, bits = seed, []
       for _ in range(2 * nsym + 126):
           b = ((s >> 14) ^ (s >> 13)) & 1
           s = ((s << 1) & 0x7FFF) | b
           bits.append(b)
       header = [(bits[2 * k], bits[2 * k + 1]) for k in range(nsym)]
       pilots = [(bits[2 * nsym + 2 * j], bits[2 * nsym + 2 * j + 1]) for j in range(63)]
       return header, pilots   # pilots[j] belongs to block j + 1
