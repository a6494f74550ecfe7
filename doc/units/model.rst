Reference model
===============

The reference model is a NumPy encoder of one band, written from the coding specification
(``doc/coding.rst``) and the standard without reference to the RTL. It produces the same
codestream as the hardware byte for byte for the reversible 5/3 path and for the fixed-point 9/7
path, and it keeps every intermediate result that a unit testbench compares against: subbands,
quantized blocks, codewords, pass records, allocation, packet headers and tile-parts. A
floating-point 9/7 path serves as the accuracy reference. The model lives in
``dv/model/ij2model`` and needs only Python 3 and NumPy. Decoding, where a command or the
self-check does it, uses the FFmpeg JPEG2000 decoder.

============== ===================================================================================
module         contents
============== ===================================================================================
dwt.py         DC level shift, tile grid, 5/3, fixed-point 9/7 and floating-point 9/7 lifting
               with symmetric extension, subband split
quant.py       synthesis norms, step sizes, the reciprocal quantizer of the hardware and the
               floating-point deadzone quantizer
roi.py         ROI masks of the subbands and bitmaps of the blocks
blocks.py      64 x 64 code-block partition, block number ``k``, ``Mb``
mq.py          MQ coder with its four tables, FLUSH and predictable termination
t1.py          tier-1 passes, contexts, distortion tables, pass records
t2.py          tag trees, packet headers, bit stuffing, SOP and EPH
codestream.py  SOC, SIZ, COD, QCD, RGN, SOT and SOD, EOC
ratecontrol.py integer hulls, prefix bins, tile histogram, key walk, fill and sizing runs of the
               rate control rules, and the floating-point reference allocation
encoder.py     ``Config`` and the band encoder
frame.py       frame settings from register writes and the expected output of every band
quality.py     decoding and PSNR
dump.py        the dump files described below
compare.py     comparison of another codestream with the model's, tile-part by tile-part
cli.py         the command line
============== ===================================================================================

Encoding a band
---------------

Run the model with ``dv/model`` on ``PYTHONPATH``. The input is a raw file of 16-bit
little-endian words in raster order, of which only the 12 least significant bits are used::

    PYTHONPATH=dv/model python3 -m ij2model encode --width 512 --height 512 \
        --tile 256 --levels 5 --in band.u16 --out band.j2k --dump build/model/band

==================== ============================================================================
option               meaning
==================== ============================================================================
``--width``          image width in samples
``--height``         image height in samples
``--tile``           tile size ``T`` (default 256), a power of two of at least ``2^levels``
``--levels``         wavelet levels, 1 to 5 (default 5)
``--layers``         layer count, 1 to 8 (default 1)
``--layer-passes``   comma-separated cumulative pass limit of each layer, 0 for every remaining
                     pass (default all 0, so one layer is lossless)
``--progression``    ``LRCP`` (default) or ``RPCL``
``--wavelet``        ``53`` (default), ``97`` for the fixed-point 9/7 of the hardware or ``97f``
                     for the floating-point 9/7
``--base-step``      9/7 step of a subband with unit synthesis norm (default 1.0)
``--qsteps``         ``QSTEP`` register words in QCD order, one per subband, instead of the steps
                     from ``--base-step``
``--rates``          comma-separated cumulative rate of each layer in 1/256 bit per sample, as
                     in ``LAYER_RATE``, 0 for every remaining pass
``--roi``            ROI rectangle ``x0,y0,x1,y1`` with ``x1`` and ``y1`` exclusive, repeatable
``--roi-shift``      ROI up-shift (default 15)
``--omit-hh``        level-1 HH blocks sent with zero passes
``--drop-planes``    no pass is coded below this bit-plane
``--style``          code-block style as a number or names: ``reset``, ``termall``, ``vcausal``,
                     ``pterm``, ``segsym``
``--sop``, ``--eph`` SOP and EPH markers on every packet
``--zero-rows``      image rows staged as zero (mid-scale), as ``first-last`` ranges, the way
                     the transform reads lines lost in staging
``--zero-blocks``    blocks sent with zero passes, as ``tile:k`` pairs
``--in``             input words
``--out``            codestream file
``--dump``           directory for the dump files
``--decisions``      also dump every MQ decision
``--quiet``          no progress lines
==================== ============================================================================

The hardware only uses tiles of 256 to 2,048. Smaller power-of-two tiles are accepted because they
keep block and tile partitions aligned, which lets a test cover many tiles with a small image.

From Python, ``ij2model.encode(words, Config(...))`` returns the whole result of a band, and
``encoder.encode_tile``, ``dwt.decompose``, ``t1.code_block`` and ``t2.tile_packets`` can be called
on their own.

Layers and rate allocation
~~~~~~~~~~~~~~~~~~~~~~~~~~

Without ``--rates`` the layers follow the pass limits. A block gets ``min(passes, limit)`` passes up
to a layer, never fewer than in the layer before, and a limit of 0 takes all of them. This matches
the hardware for every layer of rate 0.

With ``--rates`` the 5/3 and fixed-point 9/7 paths allocate passes by the rate control rules of
the coding specification: integer hulls, the prefix bins of their segments, the tile histogram,
one walk that chooses the key of every budgeted layer, one fill for all layers, and up to three
sizing runs in which the model's own tier-2 gives the exact sizes. The records therefore equal
the hardware's, and so does the codestream. ``tile.rate`` of a tile result holds the keys, the
sizes of every sizing run and of the tile as sent, the estimates ``X_l`` of every search, the
numbers of sizing runs and searches (rewrites included), the corrections, the searches that lost
a hull beat or histogram word, how the tile was sent (``sent``, ``refit`` for the records of an
earlier run written again, ``fallback`` with the first layer that repeats the one below it, or
``emptied``) and the layer named by BUDGET_LOW.

``Allocator(tile, config, zero_blocks, lost_beats, lost_bins)`` takes two optional maps from a
search number (from 1, rewrites included) to the hull beats ``(k, segment)`` that cannot be read
in that search and to the histogram bins that read as zero in it. A testbench can also call the
steps of a search on its own. They are in ``ratecontrol.py``:

=================================================== ===================================================
function                                            result
=================================================== ===================================================
``segment_bin(segment)``                            largest key below 1024 that the segment passes, -1
                                                    for none
``prefix_bins(hull, lost=())``                      prefix bin of every segment of a block, -1 from the
                                                    first segment in ``lost`` on
``tile_histogram(hulls, bins, lost=())``            length sums and first-segment counts of the 1,024
                                                    bins, with the bins in ``lost`` read as zero
``key_walk(histogram, targets, last, empty_layer)`` keys, own rooms ``W0_l`` and estimates
                                                    ``E_l(K_l)`` of layers 0 to ``last`` for the
                                                    targets ``T_l`` and ``P * M`` bytes of empty
                                                    packets a layer (key 1024 and room 0 above
                                                    ``last``)
``fill_windows(keys, last)``                        lowest prefix bin ``LB_l`` each layer fills from
``fill_rooms(keys, rooms, last)``                   room each layer fills from
``fill(hulls, bins, keys, rooms, last)``            segment counts of every layer and block after both
                                                    stages, the bytes ``spent_l`` of every layer and
                                                    the rooms left
``reachable_sizes(budgets, empty_layer)``           ``R_l`` of the budgeted layers
``starved_layers(budgets, empty_layer)``            budgeted layers whose ``R_l`` is below their empty
                                                    tile-part
=================================================== ===================================================

The floating-point 9/7 path (``--wavelet 97f``) allocates by exact trials instead, as the accuracy
reference. Its hulls use floating-point slopes of ``D_p`` scaled by ``4^p``, the squared step and
the squared synthesis norm. Each layer aims at the same effective target as the hardware, which
keeps room for the empty packets of later layers, bisects the hull slopes with the exact tile-part
size, and then offers every block its next hull point in ``k`` order, round after round, until a
whole round adds nothing.

To compare a budgeted codestream byte for byte anyway, you can take the allocation from the
codestream itself. ``t2.read_tile_allocation`` parses the packet headers of one tile-part against
the model's blocks of that tile and returns every block's cumulative passes per layer and the bytes
of each layer's packets. Set ``Config.allocation_of`` to a function of the tile index and the tile
that returns such an allocation, and the model codes the tile with it instead of its own. Every
header, codeword and length is then the model's again, and only the choice of passes came from
the other encoder. The budgets are checked separately from the layer sizes.

Blocks in ``Config.zero_blocks`` are normally left out before the allocation, so a budgeted tile
gives their bytes to the other blocks, as a reallocation by rate control does. When the codestream
unit cannot allocate the tile again (more than four zero-pass blocks, or a damaged zero-pass list),
it codes the tile from its first allocation with those blocks emptied. Put the tile's index in
``Config.kept_allocation`` for that case. The model then allocates the tile with the blocks still
in it and sets their pass counts to zero in every layer, so every layer can only shrink.

With ``CODING.PAD`` (``Config.pad``) and a nonzero rate on the last layer, every tile-part shorter
than the budget of its last layer by 6 bytes or more is filled up to that budget with COM segments
between SOT and SOD, as ``doc/units/cs.rst`` describes. ``Psot`` counts the padding.

The 9/7 paths
~~~~~~~~~~~~~

``--wavelet 97`` runs the fixed-point transform and the quantizer of the hardware. Samples enter
as ``sample * 16`` and every lifting step uses the Q14 multiplier of the coding specification with
``+8192`` and an arithmetic shift, vertical steps first at every level. The quantizer multiplies
the magnitude by the reciprocal ``r`` of the subband's ``QSTEP`` word and shifts it right by
``19 + R - eps``, then saturates it to 15 bits.

A ``QSTEP`` word carries the exponent in bits 15:11, the mantissa in bits 10:0 and ``r`` in bits
31:16. When bits 31:16 of a word given with ``--qsteps`` are 0, the model uses the nominal
``r = round(2^15 / (1 + mu / 2^11))``. Without ``--qsteps`` every subband gets the step
``base / norm`` (``norm`` the synthesis norm of the subband), rounded to the exponent and 11-bit
mantissa that QCD signals, and the nominal ``r``.

``--wavelet 97f`` runs the floating-point lifting of the standard, with the low band scaled by
``1/K`` and the high band by ``K``, and quantizes with ``floor(|c| / step)`` for the same step.
The QCD bytes of both paths are equal for equal steps, so the two codestreams can be decoded and
compared directly.

Note that the quantized magnitude must fit in ``Mb = G + eps - 1`` bits. The model stops with an
error naming the block when it does not, because no zero bit-plane count can signal it. With fine
steps the fixed-point path saturates at 15 bits where the floating-point path does not, so
compare the two paths only at steps that keep every magnitude below ``2^15``.

Region of interest
~~~~~~~~~~~~~~~~~~

With ``--roi`` the masks follow the reach rule of the coding specification for the chosen
wavelet, with the rectangles taken relative to each tile. Every block of the tile has ``Mb``
raised by the shift, coefficients inside the mask are shifted up before tier-1, and ``zbp`` counts
from the raised ``Mb`` with the shifted magnitudes. The ``coef`` records and the coefficient area
keep the unshifted values, as the hardware stores them.

The decoder separates region and background by magnitude, so a decoded image is only right when
the shift is at least the largest ``Mb`` of the tile. The decoder also refuses blocks of more than
31 bit-planes, so keep ``Mb`` plus the shift at or below that when you decode.

Frames from register settings
-----------------------------

The ``frame`` command gives the expected output of every enabled band of one frame from the
register writes of its shadow set. The top-level testbench can use it directly::

    PYTHONPATH=dv/model python3 -m ij2model frame --regs frame.txt \
        --tdata pixels.u64 --out-dir build/top/expected

The register file holds one write per line, a register name or byte offset followed by its value,
with ``#`` starting a comment. Registers not written keep their reset values, which give a
256 x 256 single-band lossless frame. ``ROI_RECT<j>`` takes its two words on one line::

    IMG_SIZE    0x012C0200      # 512 x 300
    TILING      0x1151          # 512 tiles, 5 levels, 9/7, LRCP, 1 layer
    0x108       0x04000005      # bands 0 and 2, ROI enabled
    ROI_SHIFT   15
    ROI_RECT0   0x001E0028 0x0046005A
    LAYER_RATE0 0
    QSTEP0      0x51E55C81      # eps 11, mu 0x481, nominal reciprocal
    # QSTEP1 to QSTEP15 follow in the same way

================= ===================================================================================
option            meaning
================= ===================================================================================
``--regs``        register writes: ``IMG_SIZE``, ``TILING``, ``CODING``, ``ROI_SHIFT``, ``ROI_RECT<j>``,
                  ``LAYER_RATE<l>``, ``QSTEP<i>`` or an offset
``--tdata``       the frame's pixel input as 64-bit little-endian words in raster order, band ``b``
                  in bits ``16b+15:16b``
``--in``          instead of ``--tdata``, one file of 16-bit words per enabled band, in band order
``--out-dir``     directory for ``band<b>.j2k`` and ``band<b>.transfers``
``--dump``        directory for the dump files of every band, one subdirectory ``band<b>`` each
``--quiet``       no progress lines
================= ===================================================================================

The ``QSTEP`` words are used as written, so a reciprocal of 0 quantizes every coefficient of its
subband to zero, as the quantizer rule gives.

``band<b>.transfers`` has one ``transfer`` record per tile-part transfer of the output stream (the
main header rides in front of tile-part 0 and EOC behind the last one): index, length in bytes and
CRC-32 (hex). The hardware must match every codestream byte for byte, with or without layer
budgets, and with fixed-rate padding (``CODING`` bit 25) as described under layers.

From Python, ``ij2model.encode_frame(writes, band_words)`` takes ``(offset, value)`` pairs and a
mapping from band to a height x width array of words and returns the band results.
``frame.FrameSettings(writes).config()`` gives the ``Config`` of the frame, and
``frame.split_pixel_words`` splits 64-bit input words into bands.

Comparing and measuring
-----------------------

``compare`` encodes the input with the same options and compares a codestream from the hardware
or a testbench with the model's. It names the first differing byte of every tile-part that differs,
as a marker, a packet header byte or a codeword byte of block ``k`` with its pass, and exits with
status 1 when anything differs::

    PYTHONPATH=dv/model python3 -m ij2model compare --width 512 --height 512 \
        --in band.u16 build/top/band0.j2k

``accuracy`` encodes the input with the fixed-point and the floating-point 9/7 at the same steps
and budgets, decodes both and prints their PSNR. Given a codestream, it also decodes that one and
prints its distance from the floating-point model, which is the accuracy bound of the
requirements::

    PYTHONPATH=dv/model python3 -m ij2model accuracy --width 512 --height 512 \
        --wavelet 97 --rates 819 --in band.u16 build/top/band0.j2k

``psnr`` compares an input file with a decoded 16-bit file and prints the PSNR against a peak of
4,095. ``--shift 4`` (the default) undoes the scaling of the decoder's 16-bit output::

    PYTHONPATH=dv/model python3 -m ij2model psnr --width 512 --height 512 band.u16 decoded.raw

Dump files
----------

``--dump DIR`` writes the files below. Text files are whitespace-separated tokens. A record starts
with a keyword and has a fixed number of fields after it, so a testbench can read it with
``$fscanf`` token by token and ignore line breaks. Hexadecimal fields have no prefix. Tile
directories are named ``tile_NNNN`` with the tile index in four decimal digits.

=============================== ===================================================================
file                            contents
=============================== ===================================================================
``band.txt``                    ``config`` record, one ``tile`` record per tile, and with 9/7 one
                                ``qstep`` record per subband
``header.bin``                  the main header (SOC to the end of QCD or RGN)
``band.j2k``                    the whole codestream
``tile_NNNN/samples.txt``       ``samples W H`` and the level-shifted samples, decimal, row by row
``tile_NNNN/subbands.txt``      per subband in codestream order: ``subband`` record and the
                                transform output, decimal, row by row
``tile_NNNN/blocks.txt``        per block in ``k`` order: ``block``, ``coef``, ``codeword``,
                                ``pass``, ``alloc`` and, with ROI, ``roi`` records
``tile_NNNN/coefficients.bin``  the coefficient area of the slot, 8,192 bytes per block
``tile_NNNN/records.bin``       the block record area of the slot, 2,048 bytes per block
``tile_NNNN/roi.bin``           with ROI: the ROI bitmap area of the slot, 512 bytes per block
``tile_NNNN/packets.txt``       per packet: ``packet``, ``header`` and ``piece`` records
``tile_NNNN/tilepart.bin``      the tile-part, SOT to the last packet byte
``tile_NNNN/decisions.txt``     with ``--decisions``: the MQ decisions of every block
=============================== ===================================================================

============= ====================================================================================
record        fields
============= ====================================================================================
``config``    width, height, ``T``, levels, layers, progression code (0 or 2), style, SOP, EPH,
              wavelet (0 for 5/3, 1 for fixed-point 9/7, 2 for floating-point 9/7), ROI shift
              (0 without ROI)
``tile``      index, ``tx``, ``ty``, ``x0``, ``y0``, width, height, block count, packet count,
              tile-part length
``qstep``     subband index in QCD order, the 32-bit ``QSTEP`` word used (hex)
``subband``   resolution, subband (0 LL, 1 HL, 2 LH, 3 HH), level, width, height, fraction bits,
              then width x height signed transform values
``block``     ``k``, resolution, subband, ``x0`` and ``y0`` inside the subband, width, height,
              ``Mb``, ``zbp``, pass count, codeword length, CRC-32 of the codeword (hex)
``coef``      width x height 16-bit sign-magnitude words (hex, four digits), row by row
``codeword``  codeword-length bytes (hex, two digits)
``pass``      pass number, ``L_p``, ``D_p`` (signed), ``C_p`` (hex), one record per pass
``alloc``     zero-passes flag, then the cumulative pass count of each layer
``roi``       with ROI only: the block's ROI mode (0 none, 1 all, 2 bitmap)
``packet``    packet number, layer, resolution, header length, piece count, packet length with
              SOP and EPH and bodies
``header``    header-length bytes (hex), without SOP and EPH
``piece``     ``k``, byte offset in the codeword, length, CRC-32 of the codeword prefix up to
              the end of the piece (hex)
============= ====================================================================================

The transform values in ``subbands.txt`` are what ij2_dwt sends to ij2_cstore. They are integers
for 5/3 (0 fraction bits) and fixed-point values with 4 fraction bits for the fixed-point 9/7. For
the floating-point 9/7 they are the floating-point output times 16, rounded to the nearest
integer, so that you can set the two 9/7 paths side by side. The ``coef`` records and
``coefficients.bin`` hold what ij2_cstore writes, which for 9/7 is the quantized value.

Binary areas follow the slot layout of ``doc/interface.rst``. In ``coefficients.bin`` the samples
outside the block's width and height are zero. In ``records.bin`` the allocation word carries the
block's pass count in bits 15:8 (0 for a block sent with zero passes), and every layer entry has
the cumulative pass count, length and prefix CRC. In ``roi.bin`` sample ``x`` of row ``y`` is bit
``x mod 8`` of byte ``8*y + x/8``. A block sent with zero passes has a zero record header and zero
pass entries, because no engine writes them. Do not compare those fields for such a block.

``decisions.txt`` holds, per block, ``block k passes decisions``, then one ``pass p end`` record
per pass (``end`` is the decision count at the end of the pass), then one ``context decision``
pair per MQ decision in coding order. The segmentation symbol, when enabled, is four decisions in
context 18 at the end of each cleanup pass.

Coding choices in the model
---------------------------

The model follows the coding specification. The points below are not spelled out there, and the
model's choice is the one the hardware must match.

* ``D_p`` is the plain sum of the table values of the pass, in units of ``2^-13 * 4^p`` for the
  pass's own bit-plane ``p``. It carries no subband weight.
* The length of a pass other than the last is backed off by one byte when its last byte is 0xFF.
  Because a 0xFF in a codeword is never followed by another, one step is always enough. With
  termination on each pass no back-off is needed, because FLUSH and predictable termination never
  leave a 0xFF at the end of a segment.
* With termination on each pass, every pass is its own codeword segment, and the packet header
  sends one length per pass.
* With the reset style, the contexts return to their initial states after every pass.
* Dropping ``n`` planes codes no pass below bit-plane ``n``. ``zbp`` is unchanged, and a block with
  nothing at or above plane ``n`` codes no pass.
* Omitting level-1 HH gives those blocks zero passes, ``zbp = Mb`` and ROI mode NONE, as their
  descriptors carry. Their ``coef`` records still hold the quantized transform output, although
  the hardware never writes their coefficient area.
* A block given zero passes for any other reason keeps the ``zbp`` of its coefficients, which
  still enters the zero bit-plane tag tree of its subband.
* Arithmetic coding bypass is not modeled, and the model refuses it.

Self-check
----------

``make test-model`` runs ``dv/model/test_model.py``. It encodes synthetic 12-bit images, decodes
each codestream and requires lossless codestreams to decode to the input. It also walks every
codestream's markers and checks every codeword and pass record. The run takes about a minute and
a half on one core and ends with the count of passed and failed checks. A check listed in
``dv/model/KNOWN_ISSUES`` is reported as a known issue and does not fail the run. You can run
single checks by name, for example ``python3 dv/model/test_model.py fixed_97_lifting``.

Every codeword is checked for a ``zbp`` that matches its largest magnitude, ``3 * Np - 2`` passes,
nondecreasing ``L_p`` ending at the codeword length, no other ``L_p`` ending on 0xFF, ``C_p``
equal to the CRC-32 of the prefix, no byte above 0x8F after a 0xFF and no final 0xFF. For blocks
whose magnitudes stay below 128 the distortion tables are exact, so the test also requires the
``D_p`` of such a block, each scaled by ``4^p``, to add up to ``8192`` times its energy minus
``2048`` per nonzero sample.

==================================== ===========================================================
check                                what it shows
==================================== ===========================================================
MQ reference sequence                the coder reproduces the test sequence of ITU-T T.88,
                                     Annex H.2
MQ decoder                           an independent decoder of Annex C.3 returns the recorded
                                     decisions from every codeword, in six code-block styles
truncated passes                     the first ``L_p`` bytes of a codeword, padded with 0xFF,
                                     decode every decision up to pass ``p``, including lengths
                                     backed off from a 0xFF byte
distortion tables                    integer tables equal the formulas of the specification
5/3 inverse, subband sizes, ``k``    the transform inverts, sizes and numbering as specified
lossless images                      noise, gradients, smooth scenes, flat, all-zero and
                                     upper-bit inputs, images of 1 x 1, one column and one
                                     row, edge tiles of one sample, tiles of 32 to 512 and one
                                     to five levels
packet options                       SOP and EPH, RPCL, three and eight layers
code-block styles                    TERMALL, VCAUSAL, SEGSYM, RESET, PTERM and a combination
fixed-point 9/7 lifting              the model equals a sample-by-sample implementation of the
                                     specification on shapes from 1 x 1 to 64 x 65
fixed-point 9/7 value range          every lifting value and neighbor sum stays below 2^20 over
                                     all inputs, from the L1 norm of its linear function, and a
                                     full-scale tile comes within 1 % of the level-1 sum bound
fixed-point quantizer                reciprocals, shifts in both directions and saturation equal
                                     a direct implementation, within one step of the exact
                                     quotient
fixed against floating point         PSNR after decoding at equal steps and at 3.75:1 and 7.5:1
fixed-point 9/7 edges and styles     one-sample edge tiles, two layers, omitted level-1 HH and
                                     four code-block styles decode within their budgets
fill with coarse hulls               the same settings on noise use 98 % of each budget
rate control rules                   segment bins equal a scan of all 1,024 keys, also where
                                     F clips and the passed keys have gaps; a small tile worked
                                     by hand gives its histogram, keys, rooms, fill windows and
                                     counts, with the next bin taken first; the key walk equals a search that estimates every
                                     key from the blocks' own counts; scripted sizing runs end
                                     sent, refit, in the fallback and emptied after lost beats,
                                     with the corrections worked by hand, and a layer short
                                     after an over run stays below that run's correction;
                                     layers starved by their reachable size are sent empty
eight budgeted layers                every layer of an eight-layer 9/7 tile with SOP uses 98 % of
                                     its budget
9/7 and rate control                 every tile and layer within its budget, at least 98 % of
                                     each budget of 1,000 bytes or more used where hull points
                                     remain (smaller layers reported), PSNR above a floor, at
                                     most three sizing runs and four searches a tile
ROI                                  masks equal the support of synthesis impulses for 5/3 and
                                     9/7, ROI codestreams decode losslessly, the region keeps
                                     its quality under a tight budget with 5/3 and with the
                                     fixed-point 9/7, background blocks code against the raised
                                     ``Mb``, omitted level-1 HH blocks have mode NONE, and a
                                     shifted block codes from its top plane
level-1 HH omitted                   the decoder output equals the model's inverse without
                                     level-1 HH
two planes dropped                   decodes with the expected pass counts
layer boundary on 0xFF               a layer that would end on a 0xFF byte is backed off, and
                                     no marker code appears inside packet data
zero-pass blocks                     the decoder output equals the model's own inverse with
                                     those blocks cleared
closed tile                          a tile closed at packet 3 (``Config.closed_tiles``, as a
                                     tier-2 fault closes it) sends one zero byte for every later
                                     packet and decodes as the same tile with the blocks of those
                                     packets at zero passes
lost staging rows                    rows staged as zero decode as mid-scale, the rest exactly
horizontal-first order               encoding with the horizontal steps first does not decode
                                     losslessly, which confirms the vertical-first order
command line and dumps               every dump file reads back to the in-memory result, for
                                     5/3 and for the fixed-point 9/7 with a given reciprocal
frame settings                       register writes by name and offset give the codestreams
                                     of the enabled bands, and the padding bit reaches the config
fixed-rate padding                   padded tile-parts equal their budget, COM segments hold
                                     zeros and split at 65,537 bytes, and the stream decodes
allocation read-back                 the allocation parsed from eight-layer tile-parts, with and
                                     without TERMALL, SOP and EPH, equals the model's and codes
                                     the same codestream again
accuracy command                     the command rates a codestream against both 9/7 paths
compare                              a flipped byte is named with its tile, packet and block
==================================== ===========================================================

The fixed-point and floating-point 9/7 paths measured in the self-check, as PSNR after decoding:

=============================== ============ ================ ==========
case                            fixed-point  floating-point   difference
=============================== ============ ================ ==========
smooth 300 x 260, base step 8   61.53 dB     61.54 dB         -0.01 dB
smooth 300 x 260, base step 64  48.59 dB     48.59 dB         0.00 dB
noise 200 x 160, base step 8    64.77 dB     64.80 dB         -0.03 dB
noise 200 x 160, base step 64   46.42 dB     46.42 dB         0.00 dB
smooth 384 x 320 at 3.75:1      61.56 dB     61.56 dB         0.00 dB
smooth 384 x 320 at 7.5:1       54.86 dB     54.90 dB         -0.04 dB
=============================== ============ ================ ==========

The fixed-point transform stays within 0.76 of the floating-point coefficients on full-range
noise over five levels. Over every input, the largest lifting value is 416,921 and the largest
neighbor sum ``y[i-1] + y[i+1]`` is 794,816. A full-scale 48 x 48 tile with the signs of the
level-1 worst case reaches a neighbor sum of 709,424. Every lifting value therefore fits in 20
bits of two's complement, but a neighbor sum needs 21.

Rate control study
------------------

``make rate-study`` runs the rate control of the model, without the RTL, on three sets of
settings and prints every tile as it goes. The 9/7 runs at 3.75:1 and 7.5:1 code 512 x 512
scenes of ``dv/accept/scenes.py`` with the settings of the acceptance rate runs, and compare the
PSNR with the floating-point model at the same budget. ``SEEDS`` selects the scenes (11, the
scene of the acceptance runs, by default, or a range such as ``1-20``). The pcrd unit cases of
``dv/pcrd/rate_case.py`` and the eight-layer throughput settings of ``dv/accept/accept_rate.py``
follow. The run fails when a tile is over its budget, or when a 9/7 tile uses less than 98 % of
its budget or ends more than 0.2 dB below the floating-point model.

``make rate-study SEEDS=1-20`` gave the figures below.

======================================== =========== ============= =========== ============
settings                                 tiles       lowest use    worst PSNR  sizing runs
======================================== =========== ============= =========== ============
9/7 at 3.75:1, scenes 1 to 20            80          98.82 %       -0.151 dB   1 or 2
9/7 at 7.5:1, scenes 1 to 20             80          98.14 %       -0.067 dB   1 or 2
eight layers, 256 x 256 tiles            4           95.2 %        not run     2
eight layers, 2048 x 32 tiles            4           98.7 %        not run     2
======================================== =========== ============= =========== ============

No tile went over its budget. Of the pcrd cases, ``key_steps`` (a 128 x 128 tile with one level
and four blocks) ends its layers 1 to 3 at 75 % to 49 % of their reachable sizes, and
``one_level`` its layer 0 at 94 %, because the next segment of every block is larger than the
room left.
