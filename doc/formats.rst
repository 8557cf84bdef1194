Formats
=======

Conventions: byte ``b`` of a flit, chunk or slot is bits ``[8b+7:8b]`` of the vector that holds
it; multi-byte fields are little endian; bit ranges are ``[msb:lsb]``. Every constant named here
has the same name in ``dnb_pkg``.

Flit formats
------------

Three formats exist. The adapter's link state manager picks the best one both dies support
(256B, then 68B, then Raw; ``CTRL.FMT_MASK`` removes formats from the local offer).

===========  ==========  =============================================  ==========================
Format       Flit bytes  Layout                                         CRC and retry
===========  ==========  =============================================  ==========================
``FMT_256``  256         12-byte header, 15 slots of 16 bytes,          CRC-32C over bytes 0..251
                         4-byte CRC                                     and the sequence number,
                                                                        in bytes 252..255; retry
``FMT_68``   68          2-byte header, 4 slots of 16 bytes,            CRC-16 over bytes 0..65
                         2-byte CRC                                     and the sequence number,
                                                                        in bytes 66..67; retry
``FMT_RAW``  256 or 68   the 256-byte layout when ``FDI_BYTES`` = 256,  none: CRC bytes are
                         else the 68-byte layout                        zero and not checked, no
                                                                        sequence numbers, no retry
===========  ==========  =============================================  ==========================

Format codes (``fmt_e``: ``STATUS`` format field, ``LM_PARAM_RSP`` info[1:0]): ``FMT_RAW`` 0,
``FMT_68`` 1, ``FMT_256`` 2. Format masks (``CTRL.FMT_MASK``, ``CAP0`` formats,
``LM_PARAM_REQ`` info[2:0]): bit 0 Raw, bit 1 68B, bit 2 256B.

Raw format has no error detection of any kind: a bit error on the lanes reaches the protocol
layer unnoticed, a flit lost in a retrain is gone, and AXI requests and responses carried over
Raw are as reliable as the lanes. Raw is for links whose bit error rate the system accepts as
zero. What Raw does guarantee is that no AXI request hangs: a retrain in Raw format takes
``link_up`` down (link state manager, adapter section), so every outstanding request gets its
one response, with ``SLVERR``.

A slot is 16 bytes (``SLOT_BITS`` = 128) and carries either one message header or 16 bytes of a
message's data. The slot map in the flit header gives each slot's type:

============  ====  ==========================================================
Slot type     Code  Meaning
============  ====  ==========================================================
``ST_EMPTY``  0     unused (all-zero bytes)
``ST_REQ_H``  1     request class header (AW, AR, W strobe)
``ST_REQ_D``  2     request class data (W data)
``ST_RSP_H``  3     response class header (B, R)
``ST_RSP_D``  4     response class data (R data)
``ST_STR_H``  5     stream class header
``ST_STR_D``  6     stream class data
(reserved)    7     the flit is dropped and a protocol error is logged
============  ====  ==========================================================

256-byte flit header (``H256``, flit bits ``[95:0]``):

==============  =========  ====================================================================
Field           Bits       Meaning
==============  =========  ====================================================================
``kind``        [1:0]      ``FK_IDLE`` 0, ``FK_DATA`` 1, ``FK_CTRL`` 2, ``FK_PDS`` 3
``stack_id``    [2]        stack ID of a DATA flit (destinations below); zero in CTRL and
                           IDLE flits
``proto_id``    [3]        protocol ID of a DATA flit (destinations below); zero in CTRL and
                           IDLE flits
``seq``         [11:4]     sequence number of a DATA flit (zero otherwise and in Raw format)
``ack_kind``    [13:12]    ``ACK_NONE`` 0, ``ACK_ACK`` 1, ``ACK_NAK`` 2 (3 reserved = none)
``ack_seq``     [21:14]    with ACK: every DATA flit up to and including it was received good;
                           with NAK: the last good sequence number (replay from ``ack_seq+1``)
``cred_class``  [23:22]    credit class of ``cred_count``: 0 REQ, 1 RSP, 2 STREAM, 3 none
``cred_count``  [35:24]    the sender's cumulative count of freed slots of that class, modulo
                           4096 (see credits)
``slot_map``    [80:36]    slot ``i`` type at ``[36+3i +: 3]``, ``i`` = 0..14
(reserved)      [95:81]    zero
==============  =========  ====================================================================

Slot ``i`` of a 256-byte flit is flit bytes ``12+16i`` to ``27+16i`` (bits ``[96+128i +: 128]``).

68-byte flit header (``H68``, flit bits ``[15:0]``): ``kind`` [1:0], ``stack_id`` [2],
``proto_id`` [3], ``slot_map`` [15:4] (slot ``i`` at ``[4+3i +: 3]``, ``i`` = 0..3). Slot ``i``
is flit bytes ``2+16i`` to ``17+16i``. The 68-byte header has no room for sequence numbers, acks
or credits: 68-byte DATA flits are numbered implicitly (both sides count them, and the number
enters the CRC, below), and acks, naks and credits travel in CTRL flits. ``kind``,
``stack_id`` and ``proto_id`` sit at the same bits in both headers.

Destinations (``stack_id``, ``proto_id``) of a DATA flit. The transmitter stamps each DATA flit
with the destination of its slots and puts only slots of that destination in it (a flit never
mixes destinations); the receiver routes by ``stack_id`` (AXI stack or management stack) and,
inside the AXI stack, each slot by its slot type, which names its class.

============  ============  ===================================  ================================
``stack_id``  ``proto_id``  Destination                          Slot types allowed
============  ============  ===================================  ================================
0             0             AXI4 memory-mapped (``DST_AXI_MM``)  ``ST_REQ_H``, ``ST_REQ_D``,
                                                                 ``ST_RSP_H``, ``ST_RSP_D``
0             1             AXI4-Stream (``DST_AXI_STR``)        ``ST_STR_H``, ``ST_STR_D``
1             0             management stack (``DST_MGMT``),     none in this release
                            reserved for the sideband-free
                            management path of the next release
1             1             reserved (``DST_RSVD``)              none
============  ============  ===================================  ================================

This release enables ``DST_AXI_MM`` and ``DST_AXI_STR``. A DATA flit is rejected when its
destination is not enabled (``stack_id`` = 1) or when any slot has type ``ST_RSVD``. A slot
type that its destination does not allow is a transmitter error that the receiver does not
check: the slot is routed by its type. The retry receiver makes
this decision in the same cycle as its CRC decision and before any acknowledgement: a rejected
flit is handled as a bad flit in the CRC formats (not delivered, not acknowledged, error state
and nak, so the partner replays it), and dropped in Raw format; either way it is counted in
``CNT_PROTO_DROP`` and logs ``ERR_PROTO``. A flit that passed its CRC is rejected only when
the partner sent it so, which a correct partner never does: the transmitter stamps the
destination of every DATA flit and sends a flit only to an enabled destination. The unpacker
routes every delivered flit by its destination and drops none.

Flit kinds:

* ``FK_DATA``: carries slots. In the CRC formats it is numbered, stored in the retry buffer and
  replayed. In 256B format the sequence number is also in the header and the receiver checks it.
* ``FK_CTRL``: link control, never stored or replayed; its information is cumulative, so a lost
  CTRL flit is repaired by the next one. Slot 0 carries (bits of the slot):
  ``[0]`` ack valid, ``[1]`` nak, ``[2]`` replay start, ``[15:8]`` ack or nak sequence number
  (as ``ack_seq``), ``[23:16]`` replay start sequence number (the sequence number of the next
  DATA flit sent), ``[24]`` credits valid, ``[36:25]`` REQ cumulative count,
  ``[48:37]`` RSP cumulative count, ``[60:49]`` STREAM cumulative count; all other bits and
  slots zero. The slot map of a CTRL flit is all ``ST_EMPTY``.
* ``FK_IDLE``: no content; sent only when ``CTRL.IDLE_FILL`` is set and nothing else is ready,
  to keep the mainband valid continuously for front ends that need it. Dropped by the receiver.
* ``FK_PDS``: pause of data stream (68-byte format only): the header is followed by zero bytes
  up to the end of the current RDI chunk; the receiver discards the rest of that chunk and
  expects the next flit at the start of the next chunk.

Sequence numbers are 8 bits and wrap from 255 to 0. The first DATA flit after a link reset has
sequence number 0, and each receiver's last good sequence number starts at 255. Because the
retry buffer holds at most 64 flits, a quarter of the sequence space, a sequence number is never
ambiguous.

Sequence number in the CRC. In both CRC formats the sequence number ``s`` of a DATA flit is
covered by its CRC, as if it were an extra byte sent ahead of byte 0. The CRC field of a DATA
flit holds ``CRC(bytes) ^ SEQ_TERM(s)``; CTRL and IDLE flits hold ``CRC(bytes)`` alone (their
``SEQ_TERM`` is that of 0, which is zero). ``CRC(bytes)`` is the CRC of the covered bytes as
defined in the CRC section. ``SEQ_TERM(s)`` is the CRC register after the bit-serial reference
of the CRC section has processed, from an all-zero register, the 8 bits of ``s`` (bit 7
first) and then ``8 * covered bytes`` zero bits; it is linear in ``s``, so it is the XOR of
one constant per set bit of ``s``. The transmitter uses the number it gives the flit (new or
replayed); the receiver checks every DATA flit against its own count ``r`` of the DATA flit
it expects next (adapter section, retry engine), not against a header field. A deleted,
repeated or reordered DATA flit therefore fails its check in both formats: the difference of
two sequence numbers is a non-zero error pattern of at most 8 bits in the extra byte, which
every CRC of the project detects. Together with errors in the flit it is one error pattern
over the extra byte and the covered bytes (536 bits at 68 bytes, 2,024 at 256), to which the
detection properties of the CRC section apply. In 256-byte flits the ``seq`` header field is
sent as well and must equal ``r``.

Flits on the raw boundary
-------------------------

The adapter sends a stream of flits as a stream of RDI chunks of ``RDI_BYTES`` bytes. The
256-byte flit at ``RDI_BYTES`` = 256 is one chunk. Otherwise flits are packed back to back
across chunks with no gap, on 4-byte granules (68 and 256 are multiples of 4, so a flit always
starts on a granule): the first flit after a pause starts at byte 0 of a chunk, and each next
flit starts where the previous one ended. At Baseband-DFE in 68-byte format the first flit takes
chunk bytes 0..67, the second 68..135, the third 136..203, the fourth 204..255 and 0..15 of the
next chunk, and so on (17 chunks carry 64 flits). At RF-control a 68-byte flit spans 4.25
chunks of 16 bytes.

When the transmitter has no next flit and the current chunk is partly filled, it writes the PDS
granule (``PDS_GRANULE``: four bytes, ``kind`` = ``FK_PDS`` in bits [1:0], every other bit
zero) at the next flit position and zero bytes to the end of the chunk, then sends the chunk.
A PDS is never needed where a flit ends exactly on a chunk boundary, and never in the 256-byte
format at ``RDI_BYTES`` = 256. An RDI chunk is always sent whole: the valid framing on the
lanes marks whole chunks.

The receiver looks at the first granule of every flit position (the granule where the next
flit would start):

* the granule is ``PDS_GRANULE`` and every byte after it to the end of the chunk is zero: a
  PDS. The receiver drops the rest of the chunk; the next chunk starts a new flit at byte 0.
* the granule's ``kind`` is ``FK_PDS`` but the granule or the rest of the chunk is not exactly
  that (a framing error): the receiver drops the rest of the chunk as for a PDS, and marks the
  next flit it presents bad. In the CRC formats, so is a granule that differs from
  ``PDS_GRANULE`` only in one ``kind`` bit (``32'h1`` or ``32'h2``) with zero bytes to the end
  of the chunk: no flit of a CRC format starts that way (a DATA flit has a slot, a CTRL flit
  an ack or a nak in its first slot bits), so it is a PDS with a bit error.
* anything else starts a flit.

A bad flit fails the retry receiver's check, which naks; the replay that follows starts after
one empty transfer slot (adapter section, gearboxes), where both sides find the flit alignment
again. So no single bit error in a PDS or in a flit's first granule makes the receiver take
bytes for a flit that are not one, or skip a flit, without a nak.

Fields the receive path acts on before the CRC check: only the first granule of each flit
position, by the rules above (the RX gearbox's framing), and, inside the CRC check itself, the
``kind`` field, which selects ``SEQ_TERM(r)`` for a DATA flit: a ``kind`` bit error there is
part of the error pattern the CRC detects, because ``kind`` lies in the byte right after the
extra sequence byte (a pattern within 16 bits). The CRC check's result gates every other use
of a received field (sequence number, replay start, acks, credits, destination, slot map).

CRC
---

Two polynomials, both computed MSB-first over the bytes in order (byte 0 first, bit 7 of each
byte first), initial value all ones, no final inversion, no reflection:

* ``CRC16_POLY`` = ``0x1021`` (x^16 + x^12 + x^5 + 1) for 68-byte flits, over 66 bytes.
  It detects every error of odd weight (the polynomial has x+1 as a factor), every two-bit error
  within 32,767 bits (the order of x modulo the polynomial is 32,767; the flit has 528 covered
  bits) and every burst of up to 16 bits.
* ``CRC32_POLY`` = ``0x1EDC6F41`` (CRC-32C) for 256-byte flits, over 252 bytes. It detects every
  error of odd weight (x+1 is a factor), every two-bit error within the 2,016 covered bits (the
  order of x modulo the polynomial exceeds 70,000) and every burst of up to 32 bits.

The CRC result is stored little endian: bit 0 of the CRC register in bit 0 of the first CRC
byte. A bit-serial reference: for each covered bit ``d`` in order, ``fb = crc[msb] ^ d;
crc = crc << 1; if (fb) crc ^= POLY``.

Scrambler
---------

Each data lane (logical lane before lane mapping, counted across modules as ``m*LANES + l``;
at half width the active half's logical lanes, ``l`` from the half's base) has
a 23-bit Fibonacci LFSR with polynomial x^23 + x^21 + x^16 + x^8 + x^5 + x^2 + 1. Per step
the output bit is ``s[22]``, and the state shifts left by one with
``s[22]^s[20]^s[15]^s[7]^s[4]^s[1]`` entering ``s[0]``. The seed of lane ``n`` is
``SCR_SEED_BASE ^ (n * SCR_SEED_STEP)`` truncated to 23 bits (a constant per lane), with
``SCR_SEED_BASE`` = ``23'h1DBFBC`` and ``SCR_SEED_STEP`` = ``23'h0A3C15``; a seed of zero is
replaced by ``23'h000001``. One lane word of ``W`` bits uses ``W`` steps: bit ``j`` of
the word (sent ``j``-th) is XORed with the ``j``-th output bit. The LFSR advances only for lane
words that carry RDI data (a data word by the valid lane's majority rule); idle words (valid
word zero) leave it unchanged. Both sides reset every lane's LFSR to its seed on entry to
LINKINIT, so the first data word after training uses the seed state on both sides. Valid and
track lanes are not scrambled.

Resynchronization: every ``SCR_SYNC_WORDS``-th (16th) data word since the last reseed carries
the sync valid word ``vld_sync_word`` instead of all ones: its last byte is ``SCR_SYNC_BYTE``
(``8'hE7``) and every other byte all ones (``32'hE7FFFFFF`` at ``W`` = 32, ``16'hE7FF`` at
``W`` = 16, ``8'hE7`` at ``W`` = 8),
so a receiver with another lane word width finds it in the same byte; it is a data word by the
majority rule and 2 bits away from all ones. After sending it the transmitter reloads every LFSR with its seed; after
receiving a data word whose module-0 valid word equals it exactly, the receiver does the same.
A valid word misjudged by the receiver (a data word taken as idle or the reverse) therefore
garbles at most ``SCR_SYNC_WORDS`` data words, which the adapter's CRC and replay recover in the
CRC formats (in Raw format they are delivered as received). At half width the sync word is
always a high half (pairs start at even counts), and it and every idle word also end the
receiver's half-width pair, since the transmitter never splits a pair.

Training patterns
-----------------

All patterns are defined on each lane's bit stream (bit ``j`` of a word sent ``j``-th) and,
except ``PAT_LFSR`` (a serial keystream) and the marker, repeat per byte, so that a receiver
with another lane word width and an unknown byte phase sees the same pattern (logical PHY
section, mixed pairs). ``W`` = the transmitter's lane word bits.

===================  =====================================================================
Pattern              Definition
===================  =====================================================================
``PAT_VALID``        valid lane, and physical lanes 0 and ``PHY_LANES-1`` (the spare copy
                     of valid repair): ``8'h0F`` in every byte (``16'h0F0F`` at ``W`` = 16);
                     other data lanes zero
``PAT_LANE_ID``      data and spare lane ``p`` (physical index within the module, TX side)
                     sends ``id`` in every byte, with ``id`` = ``8'h80 | p`` (``p`` < 127:
                     never zero nor all ones, so no dead lane matches an ID); valid lane
                     sends ``PAT_VALID``
``PAT_LFSR``         each physical lane ``p`` of module ``m`` sends its scrambler LFSR output
                     with zero data (seed of lane ``m*PHY_LANES + p``), valid lane all ones
``PAT_DESKEW``       all lanes of all modules, including valid: zero words, then one word of
                     all ones (the marker) on every lane in the same cycle, then zero words;
                     the receiver takes an all-ones word as the marker only after a word
                     that is not all ones on the same lane (narrow mode: the first all-ones
                     partner word after a byte that is not all ones)
``PAT_TRACK``        track lane at all times while the mainband is on: ``16'hAAAA``
                     (``8'hAA`` at ``W`` = 8, ``32'hAAAAAAAA`` at ``W`` = 32)
===================  =====================================================================

Sideband packets
----------------

The front end's sideband serializer exchanges 32-bit words at ``sbclk`` (``fe_sb_tx_word`` with
``fe_sb_tx_valid``, ``fe_sb_rx_word`` with ``fe_sb_rx_valid``). A packet is two words (no data)
or four words (with 64 bits of data), sent on consecutive valid cycles, and followed by at least
one cycle with valid low; a receiver starts a packet at the first valid word after a cycle with
valid low. Word 0 is header bits [31:0], word 1 header bits [63:32], words 2 and 3 data bits
[31:0] and [63:32].

=============  ========  ===================================================================
Header field   Bits      Meaning
=============  ========  ===================================================================
``opcode``     [7:0]     message code (table below)
``mclass``     [9:8]     ``SBC_TRAIN`` 0, ``SBC_LINK`` 1, ``SBC_REG`` 2 (3 reserved)
``has_data``   [10]      1: words 2 and 3 follow
``tag``        [15:11]   register access: request tag echoed in the completion; else 0
``info``       [47:16]   message information (per message)
(reserved)     [55:48]   zero
``check``      [63:56]   CRC-8 (polynomial ``0x07``, initial zero, MSB first) over header bits
                         [55:0] then, if present, data bits [63:0], bytes in order from byte 0
=============  ========  ===================================================================

A packet with a wrong check, a reserved class, a wrong length, or an opcode unknown for its
class is dropped and counted (``CNT_SB_ERR``), and logs ``ERR_SB_PACKET``.

Sideband message set
~~~~~~~~~~~~~~~~~~~~

Training messages (class ``SBC_TRAIN``) come in request/response pairs, one pair per training
substate; the opcode is ``{substate index, 1'b0}`` for the request and ``{substate index,
1'b1}`` for the response, where the substate index is the LTSM's state encoding
(``ltsm_state_e``, link training section). ``info`` and data per substate:

==================  ===========================================  ==============================
Substate            Request info / data                          Response info / data
==================  ===========================================  ==============================
``SBINIT``          info[3:0] protocol version (1)               info[3:0] version
``MB_PARAM``        info: [1:0] max rate (after cap), [3:2]      info: [1:0] agreed rate,
                    modules-1, [4] 64 lanes, [5] half width      [2] half width; the lower of
                    only (cap), [13:6] spares, [15:14] lane      both offers
                    word bits: ``8 << [15:14]``
``MB_CAL``          --                                           --
``MB_REPAIRCLK``    --                                           info[3:0] clock lock per module
``MB_REPAIRVAL``    --                                           info[3:0] valid usable (valid
                                                                 lane or its spare copy good)
                                                                 per module, [7:4] valid moved
                                                                 to link lane ``PHY_LANES-1``
                                                                 per module (valid repair)
                                                                 per module
``MB_REVERSAL``     --                                           info[3:0] reversed per module,
                                                                 [7:4] lane ID pattern failed
                                                                 per module: some lane of it
                                                                 failed the lane ID compare in
                                                                 both orders (``rev_err_mask``)
``MB_REPAIRMB``     --                                           data: failed lane mask of one
                                                                 module, info[1:0] the module
                                                                 (one response per link module);
                                                                 lanes 64 and up in info[31:16]
                                                                 (bit 16 = lane 64)
``MT_SPEEDIDLE``    info[1:0] rate                               info[1:0] rate
``MT_DESKEW``       --                                           info[0] deskew done (every
                                                                 valid lane aligned)
``MT_DATATRAIN``    --                                           data: lanes with errors in one
                                                                 module (pattern errors and
                                                                 lanes the deskew mapped
                                                                 out), info[1:0] the module;
                                                                 lanes 64 and up in info[31:16]
                                                                 (bit 16 = lane 64)
``MT_LINKSPEED``    info[0] local result good                    info[0] responder's own result
                                                                 good
``MT_REPAIR``       info[0] half width                           info[0] half width
``LINKINIT``        --                                           --
``RETRAIN``         info[0] requested by the adapter             --
``L1`` / ``L2``     --                                           info[0] accepted
``TRAINERROR``      info[7:0] the state that failed (no          (no response)
                    response expected)
==================  ===========================================  ==============================

Link management messages (class ``SBC_LINK``, the adapter's LSM):

=========================  ======  ==========================================================
Message                    Opcode  Info / data
=========================  ======  ==========================================================
``LM_PARAM_REQ``           0x01    info[2:0] formats offered (bit 0 Raw, 1 68B, 2 256B),
                                   info[4:3] trained rate; data: the sender's receive pool
                                   in slots per class, [11:0] REQ, [23:12] RSP, [35:24]
                                   STREAM, other bits zero
``LM_PARAM_RSP``           0x02    info[1:0] format chosen (``fmt_e``), info[4:3] trained
                                   rate; data as request
``LM_ACTIVE_REQ``          0x03    --
``LM_ACTIVE_RSP``          0x04    --
``LM_PM_REQ``              0x05    info[0]: 0 L1, 1 L2
``LM_PM_ACK``              0x06    info[0] as request
``LM_PM_NAK``              0x07    -- (the sender cannot enter: its PM drain timed out, or
                                   ``CTRL.PM_DENY`` refuses the request)
``LM_LINKERROR``           0x08    info[7:0] error code (``err_code_e``):
                                   ``ERR_PARAM_MISMATCH``, or ``ERR_LINK_DOWN`` when the
                                   sender's protocol layer was reset
=========================  ======  ==========================================================

Register access messages (class ``SBC_REG``): ``RR_RD_REQ`` 0x01 (info: register offset [15:0]),
``RR_WR_REQ`` 0x02 (info: offset, data[31:0] write data), ``RR_RD_CPL`` 0x03 (info[0] error,
data[31:0] read data), ``RR_WR_CPL`` 0x04 (info[0] error). The tag field pairs a completion with
its request.

Protocol messages in slots
--------------------------

Header slot fields (bits of the 16-byte slot); ``msg`` [3:0] names the message:

===========  ===  ============================================================================
Message      msg  Fields
===========  ===  ============================================================================
``AW``       1    [11:4] tag, [59:12] addr, [67:60] len, [70:68] size, [72:71] burst,
                  [73] lock, [77:74] cache, [80:78] prot, [84:81] qos, [88:85] region
``AR``       2    as ``AW``
``WS``       3    W strobe header: [123:4] strobe bits ``[120p +: 120]`` of the next W beat,
                  [127:124] part ``p`` (2 parts at 1024-bit data, 1 at 256 or 512 bits)
``B``        4    [11:4] tag, [13:12] resp
``R``        5    [11:4] tag, [13:12] resp, [14] last beat included, [18:15] beats (1..8)
                  that follow as data, ``count`` = beats
``SH``       6    stream header: [11:4] tdest, [15:12] beats (1..8) that follow as data,
                  [16] the last of those beats has TLAST, [24:17] valid bytes of the last beat
                  minus one (``TKEEP`` of other beats is all ones), [88:25] TUSER of beats
                  0..7 (8 bits each)
===========  ===  ============================================================================

Tags (``AW``, ``AR``, ``B``, ``R``): the requesting die's tracker tag (protocol section, ID
remap and tracker), ``TAG_BITS`` = ``$clog2(OUTSTANDING + EXCL_TAGS)`` bits in the field's low
bits (7 at Baseband-DFE, 4 at RF-control); the bits above are sent as zero and ignored on
receipt. Tags 0 to ``OUTSTANDING - 1`` are ordinary; the ``EXCL_TAGS`` (2) tags above them
carry exclusive pairs. A ``B`` or ``R`` header carries the tag of the request it answers.

W strobes. Every W beat has an implied strobe: the byte lanes its burst's ``AWADDR``,
``AWSIZE``, ``AWBURST`` and ``AWLEN`` give beat ``n`` by the AXI4 rules for the address of each
transfer and its byte lanes (AMBA AXI protocol specification, transfer address and byte lane
equations): with ``B = 2^AWSIZE`` bytes per transfer and ``D = AXI_DATA_BITS/8`` bytes per
beat, transfer ``n`` starts at ``A_0 = AWADDR`` and, for ``n > 0``, at ``A_n =
floor(AWADDR/B)*B + n*B`` (INCR), ``A_n = W + ((AWADDR - W + n*B) mod L)`` with ``L =
B*(AWLEN+1)`` and ``W = floor(AWADDR/L)*L`` (WRAP, whose ``AWADDR`` is a multiple of ``B``), or
``A_n = AWADDR`` (FIXED); its lanes are ``A_n mod D`` up to ``(floor(A_n/B)*B + B - 1) mod D``. A full-width aligned burst's implied strobes are all ones;
a narrow or unaligned burst's are its active lanes. A beat whose ``WSTRB`` equals its implied
strobe carries no strobe information: the receiver regenerates it. Any other beat is preceded
in the class stream by its ``WS`` header slots (part 0 first; 2 at 1,024-bit data, 1 at 256 or
512 bits), which may travel in the same FDI item as the beat (interfaces section) and then cost
no cycle of their own. A receiver that finds no ``WS`` slot before a beat's data slots uses the
beat's implied strobe.

Data: a beat of ``AXI_DATA_BITS`` is ``BEAT_SLOTS`` data slots, slot ``k`` holding beat bits
``[128k +: 128]``. Messages of one class are sent in order and never interleaved with each other
inside the class, but slots of different classes may interleave freely across flits, and
within a flit when they have the same destination (REQ and RSP; flit formats section); a
message may span flits. The receiver rebuilds each class's slot stream from the slot maps, in
slot order.

Request class stream: ``AW`` headers, ``AR`` headers and W beats (each optionally preceded by
its ``WS`` slots), where the W beats of a burst follow its ``AW`` (not necessarily at
once; an ``AW`` header and its first W beat may be one FDI item) and W beats are in ``AW`` order
(AXI4 has no write interleaving). Response class stream: ``B``
headers and ``R`` headers each followed by its data beats. Stream class stream: ``SH`` headers
each followed by its beats. An ``R`` or ``SH`` header and the first beat of its group may be one
FDI item (beat item with header); the slots in the flit are the same either way.

Credits
-------

Each die has three receive buffers, one per class (REQ, RSP, STREAM), of ``CREDIT_SLOTS`` slots
each; requests and responses never share a pool, so a full request buffer never blocks the
response that would drain it. The transmitter's protocol TX bridge holds one credit counter per
class, reset and cleared to ``CREDIT_SLOTS``, and uses at most the partner's pool of that
class as the partner advertised it in the parameter exchange (``LM_PARAM_REQ``;
``dnb_adapter`` presents it on ``partner_pool_o``, valid while ``link_up`` is high): when the
partner's pool is smaller, the difference is held back (an item passes only while the counter
holds its slots plus that difference), and a larger partner pool is used up to
``CREDIT_SLOTS``. It sends a header or beat only when the class has credits for all its slots (1 for a header item, ``BEAT_SLOTS`` plus its lead header slots
for a beat item; interfaces section, FDI). A ``B`` header item of the response class is the
exception: it costs no credit and takes no slot of the receiver's pool, which holds ``B``
headers in a queue of their own sized for every write the receiver can have outstanding
(protocol section, RX bridge). The receiver's
protocol RX bridge counts the slots it has freed per class, cumulatively modulo 4096, and the
adapter sends these counts in flit headers (256B format, one class per flit, in rotation) and in
CTRL flits (all three). The transmitter adds back ``(new - last) mod 4096`` each time a count
arrives. Because counts are cumulative, a dropped or corrupted flit loses no credit as long as a
later flit carries the count: DATA flits are replayed with the current counts, and every count is
resent in a CTRL flit at the latest ``16 x CTRL.CREDIT_TIMEOUT + 15`` cycles after a flit last
carried it (flit packer section), so a count lost with a CTRL flit is repaired. Because a pool is
at most 2,048 slots, less than half of 4,096, a count is never ambiguous.
