tg_srcmon
=========

tg_srcmon watches tg_mimo's two outputs for source loss, the case where both equalizer outputs
have converged onto the same transmitted polarization. It measures the cross-correlation
``c(d) = E{x[n] y*[n-d]}`` at lags ``d = -3..+3`` symbols and the output powers over windows of
``2^cfg_win_log2`` vectors. A correlation that is large against the powers for several windows in
a row is a source loss. The same correlation estimates go back to tg_mimo as the MUCMA
decorrelation term, as described in *Processamento de sinais para redes ópticas coerentes
digitais de alta velocidade* (Signal processing for high-speed coherent optical networks),
sections 5.3 and 5.4.

The notation (``rnd_s``, ``sat_w``) is the one of the tg_mimo specification.

Ports
-----

==================== ===== ============================================================
Port                 Dir   Meaning
==================== ===== ============================================================
``in_adv``           in    tg_mimo's input valid, the unit advances only on it
``in_x_data``        in    tg_mimo's X output register, NSYM symbols
``in_y_data``        in    tg_mimo's Y output register, NSYM symbols
``cfg_win_log2``     in    window length ``2^W`` vectors, W = 0..15
``cfg_src_thresh``   in    loss threshold ``T``, the fraction ``T/256`` of ``Px Py``
``cfg_src_count``    in    consecutive hit windows for a loss (0 acts as 1)
``seq_restart``      in    level, clears all state
``src_ok``           out   high while no source loss is declared
``src_loss``         out   one-cycle pulse when a loss is declared
``mucma_corr``       out   latest window's c(d), lag d at field d+3, {Q[15:0], I[15:0]}
==================== ===== ============================================================

Vector timing
-------------

tg_srcmon runs on a clock gated by ``in_adv`` delayed by one cycle, the same enable as tg_mimo's
datapath, and ``seq_restart`` and the ``cfg_*`` inputs are registered with ``in_adv``. It therefore reads ``in_x_data``
and ``in_y_data`` as they stand in the cycle after each ``in_adv``, which in the top level is
tg_mimo's output register before that register takes its next block. Sample ``i`` is the pair
of vectors read for the ``i``-th ``in_adv`` after a reset or a cycle with ``seq_restart`` high.
In the top level, sample ``i`` is tg_mimo's output block ``i - 6`` when both units restart on the
same vector.

Samples 0 to 7 are not measured, because tg_mimo's pipeline may still hold data from before a
reset. Window ``w`` holds samples ``8 + w 2^W`` to ``8 + (w+1) 2^W - 1``. ``W`` is taken from
``cfg_win_log2`` as presented with the ``in_adv`` of the first sample of each window. The
threshold is read with the advance of sample ``i + 9`` and the count with that of ``i + 11``,
where ``i`` is the last sample of the window (see the latency below).

Correlation and power
---------------------

For sample ``i`` with symbols ``x[n]`` and ``y[n]``, ``n = 0..NSYM-1``, and negative indices
taken from sample ``i - 1`` (lane ``NSYM + n``)::

   v(d) = sum over n of x[n] conj(y[n-d])     for d = 0..3
   v(d) = sum over n of x[n+d] conj(y[n])     for d = -3..-1
   px   = sum over n of xr^2 + xi^2           py likewise

with ``x conj(y) = (xr yr + xi yi) + j(xi yr - xr yi)``. Each window sums ``v(d)`` (both
components) and the powers exactly in 48-bit registers ``C(d)``, ``Px`` and ``Py``. At the end of
the window, with ``s = log2(NSYM) + W + 5``::

   c(d) = sat_16(rnd_s(C(d)))        per component
   p    = min(65535, rnd_s(P))        for Px and Py

so ``c`` and ``p`` are per-symbol averages in units of 32 LSB^2. Two identical QPSK outputs at
+-512 give ``c(0) = p = 16384``, and independent ones give ``c`` near 0.

================= ======= ====================================================
Register          Width   Meaning
================= ======= ====================================================
``C(d)``          2 x 48  window sums of ``v(d)``
``Px``, ``Py``    48      window sums of the powers
``c(d)``          2 x 16  scaled correlation, also ``mucma_corr``
``px``, ``py``    16      scaled powers
``hits``          4       consecutive windows with a hit
================= ======= ====================================================

``mucma_corr`` is cleared by a reset or ``seq_restart`` and otherwise takes the ``c(d)`` of every
window. tg_mimo applies its own weight ``gamma``.

Source loss
-----------

A window is a hit when, for any lag,

   ``256 (cr(d)^2 + ci(d)^2) > T px py``

which is the test ``max |c(d)|^2 > (T/256) Px Py`` without a divider. All terms are exact in 40
bits. ``hits`` counts consecutive hit windows and returns to 0 on a window without one. When
``hits`` reaches ``max(cfg_src_count, 1)``, ``src_ok`` falls and ``src_loss`` pulses for one
cycle. ``src_ok`` stays low until a reset or ``seq_restart``. T = 128 declares a loss at a
correlation coefficient above 0.7 and is the default.

Latency
-------

Sample ``i`` is registered as it is read, so no product is taken straight from the input ports.
The register is held in seven copies, one for each lag, and the powers share the copy of lag +3,
because a single copy drives about fifteen multipliers per symbol and was late at full size. Its products are registered at ``i + 1``, summed over the lanes in three adder stages (the first
adds groups of eight terms, the others groups of four) and accumulated at ``i + 5``. Each product
is summed as a signed high half and an unsigned low half of 12 bits in two trees, and the
accumulator adds both, so no tree stage carries more than 19 bits. For a window ending at sample
``i``, ``mucma_corr`` changes at ``i + 6``, the squares of the correlations take three stages and
the power product and its threshold four, and the hit decision,
``src_ok`` and the ``src_loss`` pulse follow at ``i + 11``. The pulse leaves on the free-running
clock one cycle after that vector's edge.

The MUCMA loop is fixed in vectors. tg_mimo's output block ``u`` is sample ``u + 6``, so a window
ending with block ``u`` reaches ``mucma_corr`` with tg_mimo input vector ``u + 12`` and first acts on
the gradient of block ``u + 9``, which reaches the taps with the update that contains that block.

Verification
------------

The unit testbench (``make unit-srcmon NS=8 SEED=1``) drives the data inputs as tg_mimo's output
register does, one cycle after each ``in_adv``, with random bubbles. Its generator writes the
streams and the per-window averages computed in double precision.

=========== ===================================================================== ======
Test        Check                                                                 Result
=========== ===================================================================== ======
``corr``    every window's ``c(d)``, ``px`` and ``py`` equal the reference         pass
            rounded half up, for a partly correlated pair at lag -2
``reset``   as ``corr`` after a reset in the middle of an earlier stream          pass
``loss``    no hit and ``src_ok`` high on independent outputs, loss declared on   pass
            the exact vector for identical outputs (lag -1), one pulse, state
            cleared by ``seq_restart``
=========== ===================================================================== ======
