.. ============================================================================
.. air_format.rst : NVU-1 air format at bit level
.. ============================================================================

================================
NVU-1 Air Format Specification
================================

1 Frame Structure
=================

An NVU-1 frame is a stream of ternary pulses, one value per sample at
499.2 MHz. It consists of the synchronization header (preamble and SFD), the
scrambled timestamp sequence (STS), the PHY header (PHR) and the payload, in
that order. The STS has 0, 1, 2 or 4 segments. A frame without payload has
neither PHR nor payload. Every field is placed at a fixed sample offset from
the ranging marker (RMARKER), which is the first sample after the last SFD
symbol.

Samples are indexed by n, where n = 0 is the first preamble sample. The
following table gives the start and length of every field in samples. The
symbols are defined in the sections named in the last column.

.. table:: Frame fields

   ========  ===================  ===========================  =========
   Field     First sample         Length                       Section
   ========  ===================  ===========================  =========
   Preamble  0                    PSR x N                      4
   SFD       PSR x N              S x N                        4
   STS       R                    L_sts                        5
   PHR       R + L_sts            38 x 64 = 2,432              6
   Payload   R + L_sts + 2,432    N_pay x N_d                  6
   ========  ===================  ===========================  =========

The RMARKER index is R = (PSR + S) x N. The STS length is L_sts = 0 without
STS and L_sts = G x 33,280 + 512 with G segments. The frame ends after the
last payload sample, or after the last STS sample when the payload is
disabled, or at sample R when both are absent.

2 Numerology and Sample Ports
=============================

2.1 Time Base
-------------

The block runs from one 62.4 MHz clock and handles eight samples per cycle.
The following table gives the fixed figures of the time base.

.. table:: Time base

   ==========================  ===================================
   Item                        Value
   ==========================  ===================================
   Sample period T_s           1 / 499.2 MHz (2.0032 ns)
   Samples per cycle           8
   Time unit                   T_s / 128 (15.65 ps)
   Units per sample            128
   Units per cycle             1,024
   System time width           40 bits, modulo 2^40
   ==========================  ===================================

The system time T(c) of cycle c always has bits [9:0] equal to zero. Bits
[9:7] of a sample time name its lane.

2.2 Pulse Port and ADC Port
---------------------------

The TX pulse port and each ADC port carry eight lanes per cycle. Lane k of
cycle c holds the sample at system time T(c) + 128 x k, so lane 0 is the
earliest sample of the cycle. The pulse port carries one ternary value per
lane in bits [2k+1:2k], coded in 2-bit two's complement as the following
table gives.

.. table:: Ternary encoding

   =======  ==========
   Code     Value
   =======  ==========
   2'b00    0
   2'b01    +1
   2'b11    -1
   2'b10    never driven
   =======  ==========

When a frame is transmitted with its RMARKER scheduled at system time T_R
(a multiple of 128), sample n of the frame is driven at system time
T_R + 128 x (n - R) modulo 2^40, on lane (T_R / 128 + n - R) mod 8. The port
carries 2'b00 on every lane outside a frame.

3 Code Tables
=============

Firmware loads the preamble code and the SFD table while the block is idle.
No code of any standard is built in.

The preamble code has Lc = 31 or 127 ternary elements c_0 to c_{Lc-1}.
Element i is held in register CODE[i/16] (CODE0 to CODE7), bits
[2(i mod 16)+1 : 2(i mod 16)], in the encoding of section 2.2. A 31-element
code uses CODE0 and CODE1 up to bit 29. Table bits beyond element Lc-1 are
ignored.

The SFD table holds S = 8 or 16 ternary elements s_0 to s_{S-1} in register
SFD_TABLE, element j in bits [2j+1:2j] with the same encoding. Element s_0
multiplies the first SFD symbol sent. Elements beyond s_{S-1} are ignored.

A table entry of 2'b10 reads back as written and acts as 0 everywhere. For
the receiver to see the preamble end at the first SFD symbol, s_0 should not
be +1.

4 Synchronization Header
========================

The preamble symbol has N = Lc x L samples. Code element c_i is placed at
sample i x L of the symbol, and every other sample is zero. The spreading
factor L depends on the mean pulse rate, as the following table gives.

.. table:: Preamble symbol length N in samples

   ==============  ===  =========  ==========
   Mean PRF        L    Lc = 31    Lc = 127
   ==============  ===  =========  ==========
   62.4 MHz        4    124        508
   124.8 MHz       2    62         254
   ==============  ===  =========  ==========

The preamble consists of PSR copies of the symbol, with PSR from 32 to 4,096.
The SFD follows with S symbols, where SFD symbol j is the preamble symbol
multiplied by s_j. The value at sample n < R is therefore::

   x[n] = e(n div N) x c_i    if (n mod N) = i x L
   x[n] = 0                   otherwise

with e(q) = 1 for q < PSR and e(q) = s_{q-PSR} for PSR <= q < PSR + S. The
first preamble sample is sent exactly (PSR + S) x N samples before the
RMARKER.

5 Scrambled Timestamp Sequence
==============================

5.1 Segment Structure
---------------------

The STS starts at the RMARKER. Each of its G segments is a silent gap of 512
samples followed by an active part of 32,768 samples, and a final gap of 512
samples follows the last segment. The active part carries one pulse every P
samples, the first at sample 0 of the active part, and zero on every other
sample. The following table gives the pulse spacing.

.. table:: STS pulse spacing

   ==============  ===  ===================  ==================
   Mean PRF        P    Pulses per segment   AES blocks per
                                             segment
   ==============  ===  ===================  ==================
   62.4 MHz        8    4,096                32
   124.8 MHz       4    8,192                64
   ==============  ===  ===================  ==================

Pulses are numbered m = 0, 1, 2 and so on through all segments of the frame.
Pulse m = g x (32,768 / P) + j, the j-th pulse of segment g, is placed at
sample::

   n = R + 512 + 33,280 x g + P x j

5.2 Keystream
-------------

The pulse polarities come from AES-128 in counter mode. The 128-bit key K and
initial value IV are written into the write-only registers STS_KEY0 to
STS_KEY3 and STS_IV0 to STS_IV3, word 0 holding bits [31:0]::

   K  = { STS_KEY3, STS_KEY2, STS_KEY1, STS_KEY0 }
   IV = { STS_IV3,  STS_IV2,  STS_IV1,  STS_IV0  }

With the 32-bit frame counter F (section 5.3), block b of the frame is
encrypted from the counter block::

   V_b = (IV + F x 2^32 + b) mod 2^128,    b = 0, 1, 2, ...

A 128-bit value enters AES most significant byte first. Key byte k_0 of
FIPS 197 is K[127:120] (STS_KEY3[31:24]) and k_15 is K[7:0]
(STS_KEY0[7:0]). Input byte in_0 is V_b[127:120] and in_15 is V_b[7:0]. The
output bytes o_0 to o_15 of block b supply keystream bits 128 x b to
128 x b + 127, each byte most significant bit first. Keystream bit m is thus
bit 7 - (m mod 8) of byte (m div 8) mod 16 of block m div 128. This is the
keystream of a standard AES-CTR implementation with a big-endian 128-bit
counter started at V_0.

Pulse m takes keystream bit m. Bit value 0 gives +1 and bit value 1 gives -1,
so the 2-bit pulse code is {bit, 1'b1}. The transmitter and the receiver use
the same keystream. A frame without STS uses no keystream.

5.3 Frame Counter
-----------------

The frame counter F is the committed configuration field STS_FRAME. It is
copied into the active configuration at every operation start and at every
auto re-arm, like the rest of the configuration, and the hardware never
advances it. A TX or RX operation always uses the value loaded at its start.
Because firmware sets the counter of every frame from its own frame
numbering, a missed or failed frame never shifts the counter of a later
frame.

6 PHR and Payload
=================

6.1 Data Symbol
---------------

PHR and payload use burst-position modulation with BPSK (BPM-BPSK). Every
data symbol carries two coded bits, a position bit b_pos and a polarity bit
b_pol, that the convolutional encoder produces from one input bit. The PHR is
always sent at 6.8 Mb/s. The payload is sent at the rate that the RATE
field of the PHR gives. The
following table gives the symbol parameters, where N_d is the symbol length,
N_cpb the chips per burst and N_hop the number of hop positions.

.. table:: Data symbol parameters

   ==============  =========  ====  =======  =======  =============
   Mean PRF        Rate       N_d   N_cpb    N_hop    Burst starts
   ==============  =========  ====  =======  =======  =============
   62.4 MHz        6.8 Mb/s   64    8        2        0, 8, 32, 40
   62.4 MHz        27.2 Mb/s  16    2        2        0, 2, 8, 10
   124.8 MHz       6.8 Mb/s   64    16       1        0, 32
   124.8 MHz       27.2 Mb/s  16    4        1        0, 8
   ==============  =========  ====  =======  =======  =============

The chips of a burst occupy N_cpb consecutive samples. A symbol that starts
at sample n_0 and uses scrambler bits from index q on (section 6.2) has its
burst starting at::

   n_b = n_0 + b_pos x N_d / 2 + h x N_cpb

with hop h = z_q when N_hop = 2 and h = 0 when N_hop = 1. Chip i of the burst
(i = 0 to N_cpb - 1) is placed at sample n_b + i with value +1 when
b_pol XOR z_{q+i} is 0, and -1 otherwise. Every other sample of the symbol
is zero. The second half of each symbol half is never used and serves as
guard.

6.2 Scrambler
-------------

The scrambler is the LFSR with polynomial 1 + x^14 + x^15. Its output
sequence obeys::

   z_k = z_{k-14} XOR z_{k-15},    k >= 0

It is seeded at the start of the PHR from the preamble code. The seed is
z_{-15} = 1 and z_{-14+i} = 1 when c_i is -1 (code 2'b11) and 0 otherwise,
for i = 0 to 13. The forced one keeps the LFSR out of its all-zero state.

The scrambler index q starts at 0 with the first PHR symbol and advances by
N_cpb of every symbol, so it runs on without restart from the PHR into the
payload. A symbol uses z_q to z_{q+N_cpb-1}.

6.3 Convolutional Code
----------------------

The convolutional code has constraint length 7 and rate 1/2. For input bits
u_k, with u_k = 0 for k < 0 at the start of each coded block::

   b_pos,k = u_k ^ u_{k-2} ^ u_{k-3} ^ u_{k-5} ^ u_{k-6}    (generator 133)
   b_pol,k = u_k ^ u_{k-1} ^ u_{k-2} ^ u_{k-3} ^ u_{k-6}    (generator 171)

The most significant bit of each octal generator taps the current input.
The PHR and the payload are separate coded blocks. Each starts from the
all-zero state and is followed by six zero tail bits, which are encoded and
sent like data.

6.4 PHR
-------

The PHR holds 32 bits h_0 to h_31, sent h_0 first. The following table gives
its fields. Multi-bit fields are sent least significant bit first.

.. table:: PHR fields

   ======  ========  ================================================
   Bits    Field     Content
   ======  ========  ================================================
   0-9     LEN       Payload data octets, 0 to 1,023, from TX_LEN
   10      RATE      Payload rate, 0 for 6.8 Mb/s, 1 for 27.2 Mb/s
   11-15   RSVD      Sent as 0, ignored by the receiver
   16-31   PHR_CRC   CRC-16 of bits 0 to 15 (section 6.5)
   ======  ========  ================================================

With the six tail bits the PHR is 38 symbols (2,432 samples) long.

6.5 CRC-16
----------

PHR and payload each carry a CRC-16 with generator x^16 + x^12 + x^5 + 1,
initial value 0, no final inversion and reflected bit order (the CRC-16
known as KERMIT). In bit-serial form, for every message bit d in the order
sent::

   f   = r[0] ^ d
   r   = r >> 1
   r   = r ^ (f ? 16'h8408 : 16'h0000)

starting from r = 0. The CRC value is r after the last message bit, and it is
sent r[0] first. The PHR CRC covers h_0 to h_15. Over the octets of the ASCII
string "123456789", each sent least significant bit first, the CRC value is
16'h2189.

6.6 Payload
-----------

The payload data are LEN octets d_0 to d_{LEN-1} from the TX buffer. Octet d_i
is bits [8(i mod 4)+7 : 8(i mod 4)] of buffer word i/4. Every octet is sent
least significant bit first. The payload CRC-16 covers the LEN data octets,
and its value is appended as two octets, r[7:0] first, which gives
M = LEN + 2 octets and 8M bits in sending order.

The bits are packed into 6-bit Reed-Solomon symbols in sending order, the
first bit of each group in the symbol's bit 0. The last symbol is padded with
zero bits, so there are D = ceil(8M / 6) data symbols. A symbol value is the
GF(2^6) element whose bit i is the coefficient of alpha^i, where alpha is a
root of the primitive polynomial x^6 + x + 1.

The data symbols are split into B = ceil(D / 55) blocks. The first B - 1
blocks hold 55 symbols and the last holds k' = D - 55(B - 1) symbols, a
shortened RS(63,55) code. Every block is coded systematically with the
generator polynomial::

   g(x) = (x - alpha^1)(x - alpha^2) ... (x - alpha^8)

A block of k symbols m_0 to m_{k-1}, in sending order, forms
m(x) = m_0 x^{k-1} + ... + m_{k-1}. The parity is
p(x) = x^8 m(x) mod g(x) = p_7 x^7 + ... + p_0, and the block is sent as
m_0 to m_{k-1} followed by p_7 to p_0. Every coded symbol is sent bit 0
first. The coded payload is therefore 6(D + 8B) bits, and with the tail bits
it takes N_pay = 6(D + 8B) + 6 symbols of N_d samples each.

The following table gives the payload length in symbols for a few lengths.

.. table:: Payload symbols N_pay

   =======  ======  ======  ===  =======
   LEN      M       D       B    N_pay
   =======  ======  ======  ===  =======
   0        2       3       1    72
   20       22      30      1    234
   127      129     172     4    1,230
   1,023    1,025   1,367   25   9,408
   =======  ======  ======  ===  =======

7 Pulse Shape
=============

The transmit pulse and the receive filter together give the pulse p(t) seen
at the ADC. The channel model, the first-path refinement and its template
table all use this one pulse, a raised cosine with roll-off beta = 0.5 at the
sample period T_s, truncated at 8 T_s::

   p(t) = sinc(t/T_s) x cos(pi beta t/T_s) / (1 - (2 beta t/T_s)^2)  for |t| < 8 T_s
   p(t) = 0                                                          for |t| >= 8 T_s

where sinc(x) = sin(pi x)/(pi x). At t = T_s/(2 beta) = T_s and at -T_s the
removable singularity takes its limit, which is 0. The pulse has unit peak at
t = 0 and is zero at every other multiple of T_s. A pulse of amplitude a sent
at sample n_p over a path of delay tau (in seconds, any fraction of T_s)
contributes a x p(n T_s - n_p T_s - tau) to received sample n.

Note that the spectrum of p(t) reaches 374.4 MHz, beyond the 249.6 MHz
Nyquist limit of the complex samples. The samples of a delayed pulse are
therefore not a shifted band-limited sequence, and a delay estimate must be
matched against p(t) itself rather than found by band-limited interpolation.

Appendix A Example Codes and Test Vectors
=========================================

A.1 Example Codes
-----------------

The example preamble codes are Legendre sequences of prime length Lc, which
is 31 or 127. They are c_0 = 0, c_i = +1 when i is a nonzero square modulo Lc
and c_i = -1 otherwise. Because both lengths are 3 modulo 4, their periodic
autocorrelation is Lc - 1 at zero shift and -1 at every other shift. The
following table gives the CODE register words that hold them.

.. table:: CODE registers for the example codes

   ========  ==============  ==============
   Register  Lc = 31         Lc = 127
   ========  ==============  ==============
   CODE0     32'hDFD575D4    32'h7775FDD4
   CODE1     32'h3DF7FD5D    32'h5FD7D755
   CODE2     unused          32'h7DD7D55D
   CODE3     unused          32'hD5FFFDD7
   CODE4     unused          32'h7DD555FD
   CODE5     unused          32'hDFFD7DD7
   CODE6     unused          32'hFF7D7D5F
   CODE7     unused          32'h3DD5F777
   ========  ==============  ==============

The 31-element code is, from c_0 on::

   0++-++-++++---+-+-+++----+--+--

The example SFD tables, from s_0 on, are (-1, 0, -1, +1, 0, +1, -1, -1) for
S = 8 (SFD_TABLE = 32'h0000F473) and
(-1, -1, 0, +1, -1, +1, 0, -1, +1, +1, 0, -1, -1, 0, +1, -1) for S = 16
(SFD_TABLE = 32'hD3C5C74F).

A.2 Preamble
------------

At 62.4 MHz mean PRF with the 31-element example code (N = 124), the first
32 samples of the frame are::

   0 0 0 0  +1 0 0 0  +1 0 0 0  -1 0 0 0  +1 0 0 0  +1 0 0 0  -1 0 0 0  +1 0 0 0

With sample 0 on lane 0, the pulse port carries 16'h0100, 16'h0301, 16'h0101
and 16'h0103 in the first four cycles.

A.3 STS Keystream
-----------------

With K = 128'h000102030405060708090A0B0C0D0E0F, F = 0 and
IV = 128'h00112233445566778899AABBCCDDEEFF, block 0 is the FIPS 197
example and gives 128'h69C4E0D86A7B0430D8CDB78070B4C55A. The first eight
STS pulses are therefore +1, -1, -1, +1, -1, +1, +1, -1.

A.4 PHR and Payload
-------------------

The vectors below use 62.4 MHz mean PRF, the 31-element example code and a
payload of LEN = 20 octets d_i = i at 6.8 Mb/s. The scrambler seed from
z_{-15} to z_{-1} is 1 00010010000111, and the scrambler output from z_0 on
starts 10011011 00010001 01011010 01100111.

The following table gives the intermediate values.

.. table:: PHR and payload example

   ==========================  ==============================================
   Item                        Value
   ==========================  ==============================================
   PHR bits 0 to 15            16'h0014
   PHR_CRC                     16'hF2F1
   PHR h_0 to h_31             00101000000000001000111101001111
   b_pos of PHR symbols 0-7    00100110
   b_pol of PHR symbols 0-7    00110011
   Payload CRC                 16'hA185
   RS symbols D, blocks B      30, 1
   RS parity p_7 to p_0        21, 14, 47, 0, 59, 31, 27, 47
   Payload symbols N_pay       234
   ==========================  ==============================================

PHR symbol 0 has its burst at samples 8 to 15 of the symbol with chips
-++--+--, and PHR symbol 1 has its burst at samples 0 to 7 with chips
+++-+++-. With PSR = 32 and S = 8, the PHR starts at sample 4,960 and the
frame ends at sample 22,368.

All vectors in this appendix are produced by the reference model
(dv/model/nvu_model/air.py) and checked by its self-test.
