Code generator
--------------

The code generator (``kg_cg_top``) holds the code descriptor table and the code memory,
serves both to the correlator lanes, and generates code samples for the acquisition
controller. It has no built-in code. Descriptors and code memory are written by the host
and are not reset, so software writes every descriptor and every code memory word that it
uses.

Window
~~~~~~

=============  ==============  ======  =================================================
offset         name            access  description
=============  ==============  ======  =================================================
0x000 + 0x20n  DESC n, word 0  RW      word w of descriptor n (n = 0 to 63) at
+ 4w                                   0x20n + 4w, w = 0 to 7, stored as written
0x800 + 4w     CODEMEM w       RW      chips 32w to 32w + 31 of the code memory (w = 0
                                       to 511), chip n in bit n mod 32
=============  ==============  ======  =================================================

A write is answered in the cycle after the request. A descriptor read is answered three or
four cycles after the request (it waits one cycle while the acquisition generator fetches a
descriptor). A code memory read goes through the lane arbiter and is answered at most
NLANE + 5 cycles after the request. Partial writes are answered with an error and change
nothing. Reserved descriptor bits are stored and read back as written.

A descriptor write takes effect for lane reads that start in the next cycle. A lane read
started in the cycle of the write returns the old word. The acquisition generator copies
the descriptor in the cycle after ``gen_start``, so a later write does not change a running
generator. A
code memory write meeting a read of the same word in the cycle of the read returns the old
word.

Lane ports
~~~~~~~~~~

Each lane has its own copy of the descriptor table, so descriptor reads never wait.
``lane_desc_rd_en`` reads descriptor ``lane_desc_rd_id``, and the 256 bits (word w in bits
[32w + 31:32w]) appear on ``lane_desc_rd_data`` two cycles later. They hold until the
next read returns. The correlator also reads descriptors through lane 0's port, for its
command checks and its start preparation, in cycles in which lane 0 does not read.

The code memory has one read port. The requesters are the lanes, the acquisition
generator and the host, in that order, and a round-robin arbiter grants one of them per
cycle, starting its search after the one granted last. A granted request is answered with
``lane_mem_rd_ack`` and the word on ``lane_mem_rd_data`` two cycles after the grant. A
requester is not granted again until its answer has been given, so a lane that holds
``lane_mem_rd_en`` after its acknowledge makes a new request, which can be granted in the
following cycle. A request therefore waits at most NLANE + 1 grants, and is answered at
most NLANE + 3 cycles after it is made.

Chip sequence
~~~~~~~~~~~~~

The chips of a descriptor with code period L are numbered 0 to L - 1 and repeat with
period L. A period of 0 is taken as 1, and a period above 10,230 as 10,230.

* Kind 0 (LFSR pair): chip n is the XOR of the two LFSR outputs for the states after n
  steps from the initial states, where the code period and each non-zero short-cycle
  period reload the LFSR as the code descriptor section states. The output is taken
  before the step, so chip 0 comes from the initial states. Taps and output masks above
  the LFSR length are ignored.
* Kind 1 (code memory): chip n is code memory chip (F + n) mod 16,384, where F is the
  first chip in word 5.

The overlay and BOC(1,1) are applied to samples, not to chips (see below).

Acquisition generator
~~~~~~~~~~~~~~~~~~~~~

``gen_start`` takes the descriptor named by ``gen_code_id``, the rate (N = 4,096 samples
per millisecond at rate 0, N = 16,384 at rate 1) and the starting phase with whole chips
W = ``gen_phase[47:32]`` and fraction F = ``gen_phase[31:0]``. A whole-chip part at or above
L is taken as 0. Sample k (k = 0, 1, ... from ``gen_start``, continuing across transforms)
lies at code position

   X(k) = W + F / 2^32 + k L / N chips.

Its period index is p = floor(X(k) / L), its chip index is floor(X(k)) - p L and its value
is

   chip(floor(X(k)) - p L) xor ov xor (boc and (frac(X(k)) >= 1/2)),

where ov is overlay bit p mod the overlay length (0 without an overlay) and boc is the BOC
bit of the descriptor. With W = F = 0 sample k of the first period has chip index
floor(k L / N). The generator offers four samples per beat, sample 4b + i in bit i of
``gen_chips`` of beat b, and sets ``gen_last`` on every beat whose last sample is sample
N - 1 of a transform ((4b + 3) mod N = N - 1). Beats are taken with ``gen_ready``.

After ``gen_start`` the generator fetches the descriptor and writes L + 32 chips or more
into a chip buffer at one chip per cycle (a kind 1 code waits for its code memory reads),
so the first beat is offered about L + 40 cycles after ``gen_start``. Beats then follow at
one per cycle for as long as ``gen_ready`` is asserted. A ``gen_start`` at any time drops
the beats not yet taken and starts again.

``acq_gen_period`` [15:0] carries the code period L of the copied descriptor, after the rule
of the chip sequence, from the fourth cycle after ``gen_start`` until the next ``gen_start``.

The code generator has no registers apart from the window and no event bits.
