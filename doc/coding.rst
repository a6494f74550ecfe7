Coding and codestream format
============================

Iisalmi-J2K produces one JPEG2000 Part 1 codestream per enabled band and frame. Every choice that
the standard leaves to the encoder is fixed below, so that the reference model in ``dv/model`` and
the RTL agree byte for byte. References to the standard are to ITU-T T.800 (JPEG 2000 image coding
system, core coding system), cited by annex.

Samples and tiles
-----------------

A sample is the 12 least significant bits of the input word, taken as unsigned. Bits 15 to 12 are
ignored. The DC level shift subtracts 2,048, so a staged sample is a signed value from -2,048 to
2,047, written to the staging buffer as a 16-bit two's complement word.

The image origin and the tile origin are both zero. A tile is ``T = 256 << TILING.TILE`` samples
square. Tile ``(tx, ty)`` covers columns ``tx*T`` to ``min((tx+1)*T, width) - 1`` and the matching
rows. Tiles are numbered in raster order, ``index = ty * ceil(width / T) + tx``.

Wavelet transform
-----------------

Each tile is transformed on its own, with whole-sample symmetric extension at every tile edge
(Annex F). Because every tile starts at a multiple of 256, every level starts at an even
coordinate, and a row or column of ``n`` samples splits into ``ceil(n/2)`` low and ``floor(n/2)``
high coefficients. A signal of one sample passes through unchanged as a low coefficient.

At every level the vertical lifting steps are applied first, to the columns, and the horizontal
steps second, to the rows of the vertical result. This is the exact inverse of the decoder's
synthesis order (horizontal first) and must be kept, because the reversible lifting steps with
their rounding do not commute.

The reversible 5/3 steps are those of Annex F.4.8.2::

    y[2n+1] = x[2n+1] - floor((x[2n] + x[2n+2]) / 2)
    y[2n]   = x[2n]   + floor((y[2n-1] + y[2n+1] + 2) / 4)

The irreversible 9/7 path works in fixed point, so that the model and the RTL agree bit for bit.
A staged sample enters level 1 as ``x = sample * 16`` (four fraction bits, ``IJ2_97_FRAC``), and
every level works on the previous LL band in the same format. The lifting steps are those of
Annex F.4.8.2 with the filter of the CCSDS 9/7 transform, each multiplier rounded to a signed
16-bit value with 14 fraction bits:

========= ======= ============== ========
step      name    multiplier     Q14
========= ======= ============== ========
1, odd    alpha   -1.586134342   -25987
2, even   beta    -0.052980119   -868
3, odd    gamma   0.882911076    14466
4, even   delta   0.443506852    7266
5, odd    K       1.230174105    20155
6, even   1/K     0.812893066    13318
========= ======= ============== ========

Steps 1 to 4 compute ``y[i] = y[i] + ((c * (y[i-1] + y[i+1]) + 8192) >> 14)`` and steps 5 and 6
compute ``y[i] = (c * y[i] + 8192) >> 14``, where ``>>`` is an arithmetic shift, with the same
symmetric extension and the same vertical-then-horizontal order as the 5/3 path. A one-sample
signal passes unchanged. Every lifted value fits a signed 20-bit word and every neighbour sum
``y[i-1] + y[i+1]`` a signed 21-bit word, so the datapath must carry 21 bits into the multipliers.

Subbands are named by level ``d`` (1 is the finest) and orientation. At level ``d`` the low band
of level ``d-1`` (the tile itself for ``d = 1``) of size ``w x h`` gives LL ``ceil(w/2) x
ceil(h/2)``, HL ``floor(w/2) x ceil(h/2)``, LH ``ceil(w/2) x floor(h/2)`` and HH ``floor(w/2) x
floor(h/2)``. A subband may be empty. Resolution 0 is the LL band of the deepest level ``L``, and
resolution ``r > 0`` holds HL, LH and HH of level ``L + 1 - r``.

Code-blocks and numbering
-------------------------

Code-blocks are 64 x 64 and, because tile origins are multiples of 256, every subband of a tile is
partitioned from its own top-left corner. A subband of ``w x h`` has ``ceil(w/64) * ceil(h/64)``
code-blocks, the last column and row partial.

Within a band-tile the blocks are numbered ``k = 0, 1, ...`` in codestream order: resolution 0 up
to resolution ``L``, within a resolution HL, LH, HH (LL for resolution 0), within a subband in
raster order. ``k`` addresses every per-block area of the tile slot and appears in descriptors,
events and records.

Quantization and bit-planes
---------------------------

With 5/3 there is no quantization. The number of magnitude bits of a subband is
``Mb = G + eps - 1`` with ``G = 2`` guard bits and ``eps = 12 + gain``, where the gain is 0 for LL,
1 for HL and LH and 2 for HH, so ``Mb`` is 13, 14 or 15. A coefficient is held as 16-bit
sign-magnitude (bit 15 the sign, bits 14 to 0 the magnitude).

With 9/7 the coefficient ``c`` (four fraction bits) of subband ``b`` is quantized with the step
of ``QSTEP[b]``: exponent ``eps`` in bits 15 to 11, mantissa ``mu`` in bits 10 to 0, and
``r = QSTEP[b][31:16]``, which software sets to ``round(2^15 / (1 + mu/2^11))``. With the nominal
range ``R = 12 + gain`` the magnitude is ``q = (|c| * r) >> (19 + R - eps)``, saturated to ``min(Mb, 15)`` bits, and the sign is kept.
``Mb = G + eps - 1``.

The zero bit-plane count ``zbp`` of a block is ``Mb`` minus the number of bits of its largest
magnitude. An all-zero block has ``zbp = Mb`` and codes no pass. A block with ``zbp < Mb`` codes
``Np = Mb - zbp`` bit-planes and ``3 * Np - 2`` passes, the first plane with a cleanup pass only.

Region of interest
------------------

With ROI enabled, a coefficient belongs to the region when the samples it reaches in synthesis
meet one of the four rectangles. The rectangles are taken relative to the tile and clipped to it.
At each level a range of sample positions ``first`` to ``last`` gives the low coefficients ``n``
with ``2n + lo0 <= last`` and ``2n + lo1 >= first`` and the high coefficients with
``2n + hi0 <= last`` and ``2n + hi1 >= first``, where ``(lo0, lo1, hi0, hi1)`` is
``(-1, 1, -1, 3)`` for 5/3 and ``(-3, 3, -3, 5)`` for 9/7. The low range, clipped to the low band,
is the sample range of the next level. Rows and columns are mapped apart, and a subband's mask is
the product of its row and column ranges, combined over the rectangles.

A coefficient in the region has its magnitude shifted up by the ROI shift ``s`` before tier-1.
Every block of every subband then codes in ``Mb + s`` planes, whether it holds region coefficients
or not, and ``zbp`` counts from ``Mb + s``. Software must set ``s`` to at least the largest ``Mb``
of the frame's subbands (the max-shift rule), or the decoder cannot separate the region from the
background. A block is ROI mode
ALL when every coefficient is in the region, MAP when some are, and NONE otherwise. A MAP block
has a bitmap in its slot, sample ``x`` of row ``y`` in bit ``x % 8`` of byte ``8y + x/8``.

Tier-1 coding
-------------

Tier-1 follows Annex D: stripes of four rows, the significance propagation, magnitude refinement
and cleanup passes, the 19 contexts with the run-length and uniform contexts, and sign coding with
the XOR bit. The MQ coder follows Annex C, with the contexts reset at the start of each block to
state 0 and MPS 0, except the uniform context (state 46), the run-length context (state 3) and the
first significance context, context 0 (state 4).

In the default code-block style a block is one codeword, terminated after its last pass by the
FLUSH procedure of Annex C.2.9. With ``n`` the number of BYTEOUT steps since INITENC, the codeword
length is ``n`` after FLUSH, less one when the last byte is 0xFF (that byte is not sent).

Every pass has a record, used for rate control and for the integrity check of ij2_cs:

=================== ===========================================================================
field               value
=================== ===========================================================================
length ``L_p``      for the last pass, the codeword length; for any other pass,
                    ``min(n_p + 3, L_final)`` with ``n_p`` the BYTEOUT count at the end of the
                    pass, less one when the byte at ``L_p - 1`` of the final codeword is 0xFF
distortion ``D_p``  signed sum over the pass's coded samples of the table values below
CRC ``C_p``         CRC-32 (IEEE, as Python ``zlib.crc32``) of the first ``L_p`` bytes of the
                    final codeword
=================== ===========================================================================

The distortion tables work in units of ``2^-13`` of the squared bit-plane weight ``4^p``. For a
sample of magnitude ``m`` coded in bit-plane ``p``:

* when it becomes significant, let ``i`` be the seven bits of ``m`` below bit ``p`` (positions
  ``p-1`` to ``p-7``, zero below bit 0) and ``x = 1 + i/128``; the value is
  ``round(8192 * (x*x - (x - 1.5)**2))``;
* when it is refined, let ``i`` be the eight bits of ``m`` from bit ``p`` down (positions ``p`` to
  ``p-7``, zero below bit 0), ``x = i / 128`` and ``b`` bit ``p`` of ``m``; the value is
  ``round(8192 * ((x - 1)**2 - (x - 0.5 - b)**2))``.

``round`` is round half away from zero. Refinement values can be negative. A cleanup or
significance step that codes a sample as still insignificant adds nothing. ``D_p`` carries no
subband weight, which rate control applies.

The back-off from a 0xFF byte keeps a truncated codeword from ending in 0xFF, because the next
packet header byte would otherwise form a marker code with it.

With termination on each pass (TERMALL) every pass ends its own codeword segment with FLUSH, and
``L_p`` is the end of that segment. Predictable termination replaces FLUSH by the steps below,
where CT is the value that each BYTEOUT has just set, and the byte then held is dropped::

    k = 12 - CT
    while k > 0:
        C = C << CT
        BYTEOUT
        k = k - CT
    if B != 0xFF:
        BYTEOUT

Selective arithmetic-coding bypass is not supported, and COD always carries bit 0 of the style byte
as 0.

When ``CODING.DROP`` is ``n``, no pass below bit-plane ``n`` is coded. A block omitted by the
level-1 HH option has ``zbp = Mb`` and no pass. With ROI the shift is added to ``Mb`` of every
subband, and software must keep ``Mb`` plus the shift at or below 31.

Packets
-------

A tile has one precinct per resolution. Its packets follow LRCP (layer, then resolution) or RPCL
(resolution, then layer; with one component and one precinct the other loops are trivial).
Packets are numbered from 0 within the tile in the order they are sent, and that number, modulo
65,536, is the ``Nsop`` of an SOP marker.

A packet header is built as in Annex B.10:

* the first bit is 1 when at least one code-block of the packet contributes passes in this layer,
  otherwise the header is the single bit 0;
* subbands follow in resolution order (LL, or HL, LH, HH), blocks in raster order, and empty
  subbands are skipped;
* inclusion uses one tag tree per subband whose leaf is the first layer that includes the block
  (never-included blocks take the layer count), and a single bit once the block was included;
* on first inclusion the zero bit-plane tag tree codes ``zbp`` (every block's ``zbp`` is a leaf,
  included or not);
* the pass count uses the codes of Table B.4, and ``Lblock`` starts at 3 and grows by the comma
  code before the length, which takes ``Lblock + floor(log2(passes))`` bits;
* a byte 0xFF is followed by a byte carrying only seven bits, the header ends by padding with zero
  bits to a byte boundary, and a header whose last byte is 0xFF gets one more byte, 0x00.

An EPH marker follows the header when enabled. The bodies follow in the same block order.

Codestream
----------

The main header of a band and frame contains, in this order:

========= ==================================================================================
marker    content
========= ==================================================================================
SOC       0xFF4F
SIZ       ``Rsiz = 0``, image width and height, zero image and tile offsets, tile size ``T``
          in both directions, one component, ``Ssiz = 0x0B`` (12-bit unsigned), sampling 1 x 1
COD       ``Scod`` with bit 1 for SOP and bit 2 for EPH (default precincts), progression 0 for
          LRCP or 2 for RPCL, the layer count, no component transform, the level count,
          code-block exponents 4 and 4, the code-block style byte, transform 1 for 5/3 or 0 for
          9/7
QCD       5/3: ``Sqcd = 0x40`` and one byte ``eps << 3`` per subband; 9/7: ``Sqcd = 0x42`` and
          the 16-bit ``QSTEP[i][15:0]`` of each subband. Subbands are listed LL of level ``L``
          first, then HL, LH, HH from level ``L`` down to level 1
RGN       only when ROI is enabled: ``Crgn = 0``, ``Srgn = 0``, ``SPrgn`` the ROI shift
========= ==================================================================================

Each tile has one tile-part, in tile index order: SOT (``Lsot = 10``, ``Isot`` the tile index,
``Psot`` the tile-part length from the first byte of SOT to the last byte of its last packet,
``TPsot = 0``, ``TNsot = 1``), then COM marker segments for fixed-rate padding when enabled, then
SOD and the packets. EOC follows the band's last tile-part.

On the output stream a transfer (ended by ``tlast``) carries one tile-part. The main header rides
in front of tile-part 0 and EOC behind the last tile-part, inside the same transfers. Bytes are
packed from lane 0 (``tdata[7:0]`` first), ``tkeep`` has its set bits contiguous from bit 0, and
only the last beat of a transfer can be partial. ``tdest`` carries the band.

Rate control
------------

A band whose ``LAYER_RATE[0]`` is 0 is lossless, and every layer of it takes every pass. In any
other band the passes of each tile are allocated to the layers by the rules below, which use
integer arithmetic only, so the reference model and the RTL reach the same records for the same
pass records.

Numbers written ``{e, m}`` are 24-bit words, an 8-bit exponent ``e`` over a 16-bit mantissa
``m``, meaning ``m * 2^(e - 128)``. They compare as 24-bit unsigned integers. ``F(v, x)`` turns a
positive integer ``v`` with its leading one at bit ``n`` into ``{x + n - 15, m}``, where ``m`` is
``v`` shifted so that its leading one lands at bit 15, the bits shifted out dropped. An exponent
of 0 or less gives ``{1, m}``, an exponent of 256 or more gives ``{255, 0xFFFF}``, and ``v = 0``
gives 0. The product of ``{a, ma}`` and ``{b, mb}`` is ``p = ma * mb`` (32 bits) with exponent
``a + b - 112`` and mantissa ``p[31:16]`` when bit 31 of ``p`` is set, otherwise ``a + b - 113``
and ``p[30:15]``, clipped to ``{1, 0x8000}`` and ``{255, 0xFFFF}`` in the same way.

Block hulls
~~~~~~~~~~~

Pass ``p`` of a block (from 0) lies in bit-plane ``b = Mb - zbp - 1 - ceil(p / 3)``, where ``Mb``
includes the ROI shift. The running sum ``A_p`` adds ``D_p * 4^min(b, 15)`` as a 64-bit two's
complement integer. The hull is a stack of vertices, each with a sum ``A``, a length ``L``, the
pass count, the CRC, a step ``S = F(A - A_below, 128)`` and a length step ``dL = L - L_below``
(20 bits). It starts with the origin, where everything is 0. For each pass in order, with ``top``
the top vertex:

#. When ``A_p`` is not above ``A_top`` as 64-bit unsigned integers, the pass is skipped.
#. With only the origin on the stack, the pass is pushed.
#. When ``L_p - L_top`` is 0, the top is popped and the pass is tried again from step 1.
#. When ``dL_top`` is 0, the pass is pushed.
#. Otherwise the top is popped, and the pass tried again from step 1, when
   ``F(m_top * (L_p - L_top), e_top) <= F(m_new * dL_top, e_new)``, with ``{e_top, m_top}`` the
   step of the top and ``{e_new, m_new}`` that of the pass. Otherwise the pass is pushed.

Every vertex above the origin, from the bottom, is a hull segment. Its weighted step is its step
times the subband weight. For 5/3 the weight is the entry of the table below, for 9/7 the product
of that entry and ``{128 + 2R - 2eps - 14, q[23:8]}`` when bit 23 of ``q = (2048 + mu)^2`` is set,
otherwise ``{128 + 2R - 2eps - 15, q[22:7]}``, with ``R = 12 + gain`` and ``eps`` and ``mu`` from
the subband's ``QSTEP``. A block with zero passes, or whose pass records could not be read, has no
segment.

===== ============= ============= ============= ============= ============= =============
level 5/3 LL        5/3 HL, LH    5/3 HH        9/7 LL        9/7 HL, LH    9/7 HH
===== ============= ============= ============= ============= ============= =============
1     ``0x729000``  ``0x718A00``  ``0x708440``  ``0x72F759``  ``0x7182E8``  ``0x6F8A90``
2     ``0x73F200``  ``0x72A240``  ``0x70D990``  ``0x7587F4``  ``0x72FF2F``  ``0x70EF7D``
3     ``0x75E720``  ``0x748864``  ``0x72A0F9``  ``0x778DAF``  ``0x758C01``  ``0x738A59``
4     ``0x77E472``  ``0x768216``  ``0x749428``  ``0x798F68``  ``0x7791AA``  ``0x7593F4``
5     ``0x79E3C7``  ``0x788085``  ``0x769108``  ``0x7B8FDD``  ``0x799359``  ``0x7796EB``
===== ============= ============= ============= ============= ============= =============

The LL band of a tile is the LL entry of its deepest level.

Keys and bins
~~~~~~~~~~~~~

A key is an integer ``K = 4 * e + f`` from 0 to 1024, with an exponent ``e`` and a fraction
``f`` from 0 to 3. Segment ``i`` of a block, with weighted step ``W_i`` and length step
``dL_i``, passes a key below 1024 when ``W_i >= F(2^13 * (4 + f) * dL_i, e)``. No segment passes
key 1024. For a given fraction, a segment that passes an exponent also passes every smaller one.
Across fractions this can fail where ``F`` clips to ``{1, m}``. The rules do not rely on it,
because a block takes a segment by its prefix bin and not by the keys that the segment passes.

The bin ``b_i`` of a segment is the largest key below 1024 that it passes, or -1 when it passes
none. It is the largest ``4 * e_f + f`` over the fractions, where ``e_f`` is the largest exponent
that passes for fraction ``f`` and a fraction that passes no exponent is left out. A search over
the key as a whole must not be used, because it can miss the bin where ``F`` clips. A segment
whose hull beat could not be read has bin -1, and a segment with ``dL_i = 0`` has bin 1023.

The prefix bin ``p_i`` is the smallest of ``b_0`` to ``b_i`` in its block, so prefix bins never
grow along a block. At key ``K`` a block takes ``r(K)`` segments, which are the segments with
``p_i >= K`` and always its first ones.

Budgets and targets
~~~~~~~~~~~~~~~~~~~

The budget of layer ``l`` is ``B_l = floor(A * LAYER_RATE[l] / 2048)`` bytes, with ``A`` the
tile's sample count. It covers SOT, SOD and the packets of layers 0 to ``l``, in either
progression. A layer of rate 0, and every layer after it, takes every pass of every block.
The other layers are budgeted, and ``z`` is the last of them.

Every layer has ``P = LEVELS + 1`` packets, and an empty packet takes
``M = 1 + 6 * SOP + 2 * EPH`` bytes with its markers. Because every later layer costs at least
``P * M`` bytes even when it adds nothing, layer ``l`` can only reach ``R_l``, where
``R_z = B_z`` and, going down, ``R_l = min(B_l, R_(l+1) - P * M)``. ``R_l`` can be negative.
This keeps an early layer from taking room that a later layer with a slowly growing budget needs
for its own empty packets. The search of layer ``l`` aims at the target ``T_l = R_l + a_l``.
The correction ``a_l`` is signed, starts at 0 for the tile and is changed only by the sizing
runs.

Histogram and keys
~~~~~~~~~~~~~~~~~~

One pass over the segments of a tile builds two sums for every bin ``b`` from 0 to 1023.
``Lh[b]`` adds the length steps of the segments with ``p_i = b``, and ``Nh[b]`` counts the
blocks whose first segment has ``p_0 = b``. A segment with prefix bin -1 is in no bin. The sums
from the top, ``Lc(K)`` over the bins ``b >= K`` of ``Lh`` and ``Nc(K)`` of ``Nh``, are 0 at
``K = 1024``. ``Lc(K)`` is the length that the blocks take at ``K``, and ``Nc(K)`` the number of
blocks with ``r(K) > 0``. The size estimate of layer ``l`` at key ``K`` is::

    E_l(K) = 14 + (l + 1) * P * M + Lc(K) + 3 * Nc(K) + 2 * Q_(l-1)

where ``Q_(-1) = 0`` and ``Q_l = Q_(l-1) + Nc(K_l)``. A block is charged 3 header bytes in the
first layer that includes it and 2 bytes in every later layer that includes it.

The key ``K_l`` of layer ``l`` is the smallest key from 0 to ``U_l`` with ``E_l(K) <= T_l``,
where ``U_0 = 1024`` and ``U_l = K_(l-1)``. When no key in that range qualifies, ``K_l = U_l``.
Because ``E_l`` never grows with the key, the key is unique and keys never grow from one layer to
the next. The keys of all budgeted layers are chosen in one walk of the histogram from bin 1023
down, and any other method that gives the same keys gives the same records. The own room of
layer ``l`` is ``W0_l = T_l - E_l(K_l)``, or 0 when that is negative.

Fill and records
~~~~~~~~~~~~~~~~

The fill adds segments below the key of each layer. The cost of segment ``i`` of a block is
``dL_i + 3`` for ``i = 0`` and ``dL_i`` otherwise. Each layer fills from a window of prefix bins
and from a room, both known from the keys before the fill starts:

* The window of layer ``l`` takes the segments with ``p_c >= LB_l``, where
  ``LB_l = max(0, K_l - 4, K_n)`` and ``n`` is the lowest layer above ``l`` (up to ``z``) with
  ``K_n < K_l``. Without such a layer ``LB_l = max(0, K_l - 4)``. Four bins are one octave of
  slope, and the bound ``K_n`` keeps the fill of a layer inside what the next layer with a
  smaller key takes by its key, so the fill never forces a segment into that layer.
* The room of layer ``l`` is ``W0_l - W0_(l-1)``, or 0 when that is negative, when ``l >= 1``
  and ``K_l = K_(l-1)``. Otherwise it is ``W0_l``. A layer on the same key as the layer below
  leaves that layer's whole room for the segments that it may force into the layer.

The fill visits the blocks twice in block order and, for each block, layers 0 to ``z`` in
order. The first visit takes only segments of the next bin, with ``p_c >= max(LB_l, K_l - 1)``,
and the second takes the rest of the window, with ``p_c >= LB_l``. Segments of the next bin remove
more distortion per byte, so every block is offered them before any block takes a segment further
below the key. Each layer keeps its room and its sum ``spent_l`` from one block to the next and
from the first visit to the second, and ``spent_l`` starts at 0 for the search. For layer ``l``
of a block, with ``g`` the bound of the visit:

#. The floor ``f`` is the block's count in layer ``l - 1`` from the same visit, or 0 for layer 0.
   The count starts at ``s = r(K_l)`` in the first visit and at the block's count from the first
   visit in the second, and then becomes ``c = max(s, f)``. Every segment ``i`` with
   ``s <= i < f`` is forced into the layer. Its cost is added to ``spent_l`` but does not lower
   the room.
#. While the block has a segment ``c`` with ``p_c >= g`` whose cost is at most the room, the room
   is lowered by that cost, the cost is added to ``spent_l`` and ``c`` grows by 1. The first
   segment that fails ends the layer for this block in this visit.
#. ``c`` is the block's count in layer ``l``.

``X_l = E_l(K_l) + spent_l`` is the estimate of the written records of layer ``l``. The counts
of a block never shrink from one layer to the next. The record of layer ``l`` of a block carries
the cumulative passes, length and CRC of its segment ``c - 1``, or all 0 for ``c = 0``. A block
without segments has 0 in every budgeted layer, and every layer after ``z`` takes every pass.

A search is the histogram pass, the walk and the two visits of the fill, so its duration does
not depend on the number of layers. Records can be written again without the histogram and the
walk, by both visits of the fill with the keys and own rooms kept from their search. The
hardware must carry the quantities below without overflow.

============================================================== ====================================
quantity                                                       width
============================================================== ====================================
``Lh[b]``, ``Lc(K)``                                           32 bits
``Nh[b]``, ``Nc(K)``                                           12 bits, at most 2,048 blocks a tile
``2 * Q_l``                                                    15 bits, at most 2 * 7 * 2,048
``R_l``, ``T_l``, ``a_l``, ``h_l``, ``E_l(K)``, ``X_l``, rooms signed, 36 bits
``64 * S_l``, ``63 * R_l``                                     38 bits
============================================================== ====================================

Sizing runs
~~~~~~~~~~~

After each search the records are written and tier-2 measures the exact tile-part length
``S_l`` up to each layer. A budgeted layer that is not starved is over when ``S_l > R_l``, so a
lower layer must leave the later layers their empty packets and the last layer is judged against
its budget. Its proposed correction is ``a'_l = min(X_l - S_l - floor(R_l / 128), h_l - 1)``,
which aims the next search at the reachable size less a margin of 1/128 and less the error
``S_l - X_l`` of the estimate. The limit ``h_l`` is the lowest correction at which the layer was
over in this run or an earlier run of the tile, and a layer that has not been over has no limit.
The layer is short when ``64 * S_l < 63 * R_l`` and ``a'_l > a_l``. A layer is therefore never
searched again at a correction at which it was over, and it is short only while it can still
grow. Sizing run ``n``, from 1 to 3, ends in one of these ways:

#. When no layer is over or short, the tile is sent with these records.
#. Otherwise, for ``n < 3``, every layer that is over or short takes ``a_l = a'_l``, and the
   tile is searched again from the start and measured again.
#. For ``n = 3`` with no layer over, the tile is sent and its short layers are accepted.
#. For ``n = 3`` with a layer over, when an earlier run of the tile had no layer over, the
   records of the latest such run are written again with its keys and own rooms, which gives
   exactly its records, and the tile is sent without another sizing run.
#. Otherwise the tile falls back. With ``j`` the lowest layer over, ``j'`` is the largest value
   up to ``j`` for which layer ``j' - 1`` is not starved and ``S_(j'-1) <= R_(j'-1)``, where
   ``S_(-1) = 14`` so that ``j' = 0`` always qualifies. The layers below ``j'`` are written
   again with the keys and own rooms of the last run, which gives exactly its records. Every
   budgeted layer from ``j'`` up takes exactly the counts of layer ``j' - 1``, or 0 for
   ``j' = 0``. Such a layer adds nothing and its ``P`` packets are empty, so
   ``S_m = S_(j'-1) + (m - j' + 1) * P * M``, which is at most ``R_m``. The tile is sent
   without another sizing run.

Records written again must be exactly those of the run that they repeat. Every search and every
rewrite therefore keeps a signature of the hull beats that its fill could not read, and a run that
lost beats can still be written again. The fill reads the segments of the tile once in each of its
two visits, and the position of a segment is its index in the tile, counted from 0 in block order
over the blocks with segments. The signature is a CRC-32 (reflected polynomial ``0xEDB88320``,
started from all ones, not inverted at the end) of the positions of the unreadable beats in the
order read, each position given as three bytes, lowest first. When the signature of a rewrite,
the fallback's included, differs from that of the run that it repeats, every budgeted layer is
written with count 0 for every block and the tile is sent. A histogram word that cannot be
corrected only changes the keys of its search, which a rewrite keeps, so it does not enter the
signature.

A tile therefore takes at most three sizing runs and four fills, and no layer that is not starved
is sent over its budget.

Starved layers
~~~~~~~~~~~~~~

A budgeted layer is starved when ``R_l < 14 + (l + 1) * P * M``, that is, when it cannot reach
the empty tile-part up to it. Because ``R_(l-1) <= R_l - P * M``, the starved layers are always
layers 0 to some ``s``. This is known from the budgets at the start of the tile. A starved layer
counts as fitting and is never over or short, so its correction stays 0, its search finds no key
and it adds nothing. When any layer is starved, BUDGET_LOW is logged once for the tile, before
the first search. Its detail is the highest layer with ``B_l < 14 + (l + 1) * P * M``, and such
a layer exists whenever one is starved.
