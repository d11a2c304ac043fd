Interference canceller
----------------------

Each band has its own canceller (``kg_ic_band``) between the front-end interface and the
sample ring. It holds the positions of two notches and the requantizer, which turns the
8-bit stream into the 4-bit codes of the sample ring. Every sample passes through with its
flags and band sample index unchanged, and the 8-bit stream on ``out_i`` and ``out_q`` goes
to the resampler. The canceller takes every sample of the band stream, whose samples are
at least eight cycles apart, delivers it four cycles later and never stalls the
front-end interface.

Notches
~~~~~~~

The two notches are not built in this release. Each notch position is a register stage
that passes I, Q, flags and count unchanged. The notch registers read as zero and ignore
writes, the engage and settle flags stay zero, and the settle flag of every sample is
passed from the front-end interface, which sets it to zero. The events below never fire.

Requantizer
~~~~~~~~~~~

The requantizer keeps a scale S of 12 bits, the integer part of a 24-bit accumulator
R (S = R[23:12]), with 8 fraction bits (a scale of S / 256). For the 8-bit samples y_I and
y_Q of sample n, with R the value before the sample:

* z = y x S for I and for Q, a 21-bit two's complement product;
* the ring code is c = clamp(z >>> 9, -8, 7), so code c stands for level 2c + 1 in units
  of z / 256;
* when REQ_CTRL.FREEZE is clear and the sample has neither the gap nor the blank flag,
  with m = \|z_I\| + \|z_Q\| and d = (REQ_TARGET << 4) - m in 22 bits, R is replaced by
  clamp(R + (d >>> K), 0, 2^24 - 1), where K is REQ_CTRL.SHIFT.

Here >>> is an arithmetic shift right (rounding toward minus infinity). The loop holds the
mean of \|z_I\| + \|z_Q\| at REQ_TARGET / 16 levels. The reset value 128 gives 8 levels,
which puts Gaussian noise at a standard deviation of 5 levels, near the best efficiency of
the 16-level quantizer. The reset scale 32 maps the front-end stream back onto its own
codes (an 8-bit sample 16c + 8 gives code c). The time constant is about 2^(K + 12)
divided by the mean of \|y_I\| + \|y_Q\|, in samples.

The update by sample n reaches R two cycles after the cycle in which sample n is on
``out_valid``, well before the next sample. A read of REQ_SCALE requested in the cycle after
that ``out_valid`` cycle or later returns the updated scale.

Events
~~~~~~

=====  ==================  ==============================================================
bit    name                pulse
=====  ==================  ==============================================================
0      ENGAGE              a notch engaged (never, the notches are not built)
1      RELEASE             a notch was bypassed (never, the notches are not built)
=====  ==================  ==============================================================

Registers
~~~~~~~~~

Offsets are within the band's window. Every register answers two cycles after the
request. A read of an undefined offset, a write of an undefined offset, and a write with
``rb_wstrb`` other than 1111 are answered with an error and change nothing. Undefined bits
read as zero and are ignored on writes.

=======  ===============  ======  ==========  ==============================================
offset   name             access  reset       fields
=======  ===============  ======  ==========  ==============================================
0x000    REQ_CTRL         RW      8           [3:0] SHIFT K, [8] FREEZE
0x004    REQ_TARGET       RW      128         [15:0] target of \|z_I\| + \|z_Q\| in 1/16 level
0x008    REQ_SCALE        RW      32          [11:0] S; a write sets R to the value << 12
0x040    NOTCH0_CTRL      RW      0           reads 0, writes ignored
0x044    NOTCH0_FREQ      RO      0           reads 0
0x048    NOTCH0_DEPTH     RO      0           reads 0
0x04C    NOTCH0_STATUS    RO      0           [0] ENGAGED, [1] SETTLING, both 0
0x050    NOTCH1_CTRL      RW      0           reads 0, writes ignored
0x054    NOTCH1_FREQ      RO      0           reads 0
0x058    NOTCH1_DEPTH     RO      0           reads 0
0x05C    NOTCH1_STATUS    RO      0           [0] ENGAGED, [1] SETTLING, both 0
=======  ===============  ======  ==========  ==============================================

A write of REQ_SCALE in the same cycle as an update by a sample leaves the written value.
A write of a read-only register is answered with an error.

Resets
~~~~~~

``band_rst`` clears the pipeline and sets R to its reset value (S = 32) while asserted.
The registers keep their values. The core reset also returns every register to its reset
value.
