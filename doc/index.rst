Tongatapu-DSP
=============

Tongatapu-DSP is the receive DSP of a dual-polarization coherent line card for DP-QPSK and
DP-16QAM at up to 34.13 GBd. It takes four 8-bit ADC lanes (XI, XQ, YI, YQ) of 128 samples per
cycle at 533.33 MHz, which is 68.27 GS/s or two samples per symbol, and hands 4-bit LLRs to an
external FEC over AXI4-Stream. Software controls it over APB4 and sees one interrupt.

.. toctree::
   :maxdepth: 1

   architecture
   interface
   framing
   units/tg_ingress
   units/tg_cdc
   units/tg_tr
   units/tg_mimo
   units/tg_srcmon
   units/tg_foe
   units/tg_cpr
   units/tg_frm
   units/tg_demap
   units/tg_seq
   units/tg_csr
   verification
   implementation
   design_review
