Data and tag ECC
================

Every 256-bit data word is stored as a 275-bit codeword of a shortened binary BCH code with t=2, extended by an overall parity bit. The code corrects any two bit errors in the codeword and detects any three. Tag entries carry a Hamming code with an overall parity bit, which corrects one error and detects two. The coding theory follows "Error Correction Methods" (Technologies and Services on Digital Broadcasting (7), NHK), section 2.1 for the systematic cyclic code and the parity-check matrix, section 2.3 for the Galois field and section 2.4 (1) for the binary BCH code. The syndrome calculation is described in section 2.4 (2), step 1.

Field and generator
-------------------

The field is GF(2^9) built on the primitive polynomial p(x) = x^9 + x^4 + 1, and alpha is a root of p(x). The 48 primitive polynomials of degree 9 were compared by the number of ones in the encoder and syndrome matrices of the shortened code, and they range only from 4591 to 4859 in total (4636 for the polynomial chosen). The choice is therefore made by the corrector, whose variable multipliers and squaring reduce the terms x^9 to x^16 of every product. A trinomial does that with the fewest XOR gates.

A binary BCH code with t=2 has alpha, alpha^2, alpha^3 and alpha^4 as roots, and alpha^2 and alpha^4 are already conjugates of alpha. The generator is the least common multiple of the minimal polynomials of alpha and alpha^3. The minimal polynomial of alpha is p(x). The nine conjugates alpha^3, alpha^6, ..., alpha^(3*2^8) give m3(x) = x^9 + x^6 + x^4 + x^3 + 1. Both are irreducible and distinct, so the generator is their product:

g(x) = x^18 + x^15 + x^12 + x^10 + x^8 + x^7 + x^6 + x^3 + 1

The full code has length 511 with 493 data bits. It is shortened to 256 data bits, so 274 positions remain, and the overall parity bit raises the designed distance from 5 to 6.

Codeword layout
---------------

The code is systematic. Data bit j is the coefficient of x^(j+18) and check bit i the coefficient of x^i, so the codeword polynomial is c(x) = x^18 d(x) + (x^18 d(x) mod g(x)), which g(x) divides.

.. list-table:: Codeword (``dorl_pkg::CodeBits`` = 275)
   :header-rows: 1

   * - bits
     - content
     - polynomial term
   * - [255:0]
     - data word, unchanged
     - x^18 to x^273
   * - [273:256]
     - BCH check bits
     - x^0 to x^17
   * - [274]
     - overall parity, so that the XOR of all 275 bits is 0
     - none

The constant tables of the encoder, the syndrome stage and the corrector sit in ``dorl_ecc_tbl_pkg``, which ``scripts/gen_ecc_tables.py`` writes from p(x). The script derives m3(x) and g(x) itself and is the only source of generated RTL. It must be rerun whenever the polynomial changes, and the unit test fails if the committed package differs from its output.

Encoder
-------

``dorl_ecc_enc`` is combinational. Each of the 19 check bits, the overall parity included, is the XOR of a fixed subset of the data bits. The parity row is folded onto the data bits, so it does not wait for the BCH check bits.

.. list-table:: ``dorl_ecc_enc`` ports
   :header-rows: 1

   * - port
     - direction
     - width
     - use
   * - ``data_i``
     - in
     - ``WordBits`` (256)
     - data word
   * - ``code_o``
     - out
     - ``CodeBits`` (275)
     - codeword

Syndrome stage
--------------

``dorl_ecc_syn`` is combinational and fits one cycle between two registers. It computes S1 = r(alpha) and S3 = r(alpha^3) over bits [273:0] of the received word r, and the XOR of all 275 bits. Each syndrome bit is an XOR tree of at most 274 inputs.

.. list-table:: ``dorl_ecc_syn`` ports
   :header-rows: 1

   * - port
     - direction
     - width
     - use
   * - ``code_i``
     - in
     - 275
     - received codeword
   * - ``syn_o``
     - out
     - ``ecc_syn_t`` (19)
     - ``s1`` = S1, ``s3`` = S3, ``parity`` = XOR of all bits
   * - ``zero_o``
     - out
     - 1
     - every syndrome bit is 0

Corrector
---------

``dorl_ecc_cor`` takes a codeword together with its registered syndrome and returns the corrected codeword and its class exactly ``EccCorLatency`` (4) cycles later. A new word can enter every cycle. ``meta_i`` is carried alongside unchanged. The data registers of the stages load in every cycle, and the outputs are defined only in the cycles in which ``valid_o`` is set.

The error locator is solved in closed form. For two errors at positions X1 and X2, S1 = X1 + X2 and S3 + S1^3 = S1 X1 X2, so sigma1 = S1 and sigma2 = (S3 + S1^3) / S1. For one error sigma2 is 0. The inverse of S1 is read from a 512-entry constant table in which 0 maps to 0.

The roots of the locator are found without a search. The error positions e are the roots x = alpha^e of x^2 + sigma1 x + sigma2. With x = sigma1 y this becomes y^2 + y = c with c = sigma2 / sigma1^2. The map y to y^2 + y is linear over GF(2) and has the kernel {0, 1}, so the equation has solutions exactly when the trace of c is 0, and then they are y0 = M c and y0 + 1, where M is a constant 9 x 9 matrix (``SolveRows``). The two roots are X1 = sigma1 y0 and X2 = X1 + sigma1. A single error gives c = 0, so X1 = 0, which is no position, and X2 = S1. Each of the 274 positions compares both roots with its own alpha^e (``PositionRoot``) through one-hot decodes of three 3-bit slices of each root, which the positions share. A position is hit when the trace of c is 0 and either root matches. A root that is no position of the shortened code hits nothing, as it would in a Chien search.

.. list-table:: Corrector pipeline
   :header-rows: 1

   * - stage
     - work
   * - 1
     - inverse of S1 from the table, S1^3, and S3 + S1^3
   * - 2
     - sigma2 = (S3 + S1^3) times the inverse of S1, c = sigma2 times the square of the inverse, and the shape of the locator
   * - 3
     - y0 = M c, the trace of c, both roots and their match against the 274 positions, with the hits reduced by OR and XOR in groups of 16
   * - 4
     - class, bit flips and output registers

A quadratic has at most two roots, so the XOR of the hits separates one root from two. The class follows the table below, where the locator shape is taken from S1, S3 + S1^3 and sigma2.

.. list-table:: Classification
   :header-rows: 1

   * - syndrome
     - roots found
     - overall parity
     - result
     - bits flipped
   * - all zero
     - none
     - even
     - ``EccClean``
     - none
   * - S1 = 0, S3 = 0
     - none
     - odd
     - ``EccCorrected``
     - bit 274
   * - S1 = 0, S3 nonzero
     - any
     - any
     - ``EccUncorrectable``
     - none
   * - S1 nonzero, sigma2 = 0
     - one
     - odd
     - ``EccCorrected``
     - the located bit
   * - S1 nonzero, sigma2 = 0
     - one
     - even
     - ``EccCorrected``
     - the located bit and bit 274
   * - sigma2 nonzero
     - two
     - even
     - ``EccCorrected``
     - both located bits
   * - any other case
     -
     -
     - ``EccUncorrectable``
     - none

A locator whose roots fall partly or wholly in the 237 removed positions finds fewer roots than its degree and is uncorrectable. An uncorrectable word leaves the corrector unchanged. Every corrected word is again a valid codeword, check and parity bits included.

.. list-table:: ``dorl_ecc_cor`` ports
   :header-rows: 1

   * - port
     - direction
     - width
     - use
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock and asynchronous active-low reset
   * - ``valid_i``
     - in
     - 1
     - a word enters
   * - ``code_i``
     - in
     - 275
     - received codeword
   * - ``syn_i``
     - in
     - ``ecc_syn_t``
     - registered syndrome of ``code_i``
   * - ``meta_i``
     - in
     - ``MetaWidth`` (parameter, default 1)
     - carried to ``meta_o``
   * - ``valid_o``
     - out
     - 1
     - ``valid_i`` delayed by ``EccCorLatency``
   * - ``code_o``
     - out
     - 275
     - corrected codeword, or the received one when uncorrectable
   * - ``status_o``
     - out
     - ``ecc_status_e``
     - ``EccClean``, ``EccCorrected`` or ``EccUncorrectable``
   * - ``meta_o``
     - out
     - ``MetaWidth``
     - ``meta_i`` of the same word

Only ``valid``, ``meta``, the class registers and ``status_o`` are reset. The codeword, syndrome and hit registers load only with a valid word. Assertions check that ``valid_o`` follows ``valid_i`` after exactly four cycles and never otherwise, that inputs and outputs are known when valid, that no more than two positions are hit, and that a clean syndrome hits none.

Tag SECDED
----------

``dorl_secded_enc`` and ``dorl_secded_dec`` take the data width as the parameter ``DataWidth`` (default ``TagEntryW``). The Hamming part has r bits, the smallest r with 2^r >= ``DataWidth`` + r + 1, and one overall parity bit follows. For the 40-bit entry of the full size and the 44-bit entry of the pnr size r is 6, which gives the seven bits of ``TagEccW``.

.. list-table:: Tag check bits
   :header-rows: 1

   * - bits
     - content
   * - [r-1:0]
     - Hamming bits. Check bit k has the column 2^k, and data bit i has the i-th integer from 3 upward that is not a power of two (3, 5, 6, 7, 9 and so on).
   * - [r]
     - overall parity, so that the XOR of the data and all check bits is 0

The decoder is combinational. With odd overall parity it flips the one bit whose column equals the syndrome, or check bit r when the syndrome is 0. The columns in use run from 1 to ``DataWidth`` + r without a gap, so a larger syndrome with odd parity is uncorrectable. A nonzero syndrome with even parity is a double error.

.. list-table:: ``dorl_secded_dec`` outputs
   :header-rows: 1

   * - port
     - meaning
   * - ``data_o``, ``check_o``
     - corrected entry and check bits, unchanged when uncorrectable
   * - ``err_o``
     - the syndrome or the overall parity is nonzero
   * - ``ue_o``
     - an uncorrectable error was found

Verification
------------

``dv/unit/ecc/run.sh`` runs the unit checks and ends with a line of the form "N passed, N failed". It compares the committed table package with the generator output, lints each module with Verilator ``-Wall`` at full and pnr size and with slang, and elaborates the modules in Yosys, which must find no latch and no combinational loop.

The testbench drives the encoder, the syndrome stage and the corrector as one pipeline with a new word every cycle. Expected codewords, syndromes and decode results come from the Python package galois at run time (``galois.BCH(511, 493)`` over GF(2^9) with p(x), shortened to 256 data bits, and the overall parity added in Python). Each pattern is decoded by galois on the first of the two words, and the second word takes the same error estimate, because the decoder output depends only on the syndrome. The tag code is checked against a separate Python model of the Hamming code. Verilator starts from random register contents, and the run includes a reset with the pipeline full and a word in the first cycle after it.

.. list-table:: Unit test results (seed 1)
   :header-rows: 1

   * - check
     - vectors
     - result
   * - encoder equal to galois (all-zero, all-one, 256 walking ones, 64 random words)
     - 96222
     - pass
   * - clean words classified ``EccClean``
     - 322
     - pass
   * - every single-bit pattern on two words
     - 550
     - pass
   * - every double-bit pattern on two words
     - 75350
     - pass
   * - random triple-bit patterns classified ``EccUncorrectable``
     - 20000
     - pass
   * - syndrome equal to galois, latency and order
     - 96222
     - pass
   * - tag encoder, every single and double pattern on 8 entries
     - 9032
     - pass

The same script builds a directed testbench of ``dorl_data`` (``dorl_data_tb.sv``) with the behavioural RAM models. Its stimulus codewords are encoded from the generated check rows and given 1, 2 or 3 flipped bits, and the expected classes and data follow from the number of flips and the written data. It checks scrub reads on the set-level op port (class in the data event, no data on any channel, error events with source and location, the corrected word written back and read clean afterwards), the rule for a scrub of a poisoned line, a victim read with ``maint`` on that port, a partial write over a corrected old line, the priority of a set-level op over a stream of tracker reads, and partial writes over old words with one or three flipped bits, with the write op's poison set and clear, in directed cases and a sweep of 32 random writes. A poisoned write's uncorrectable old word must raise no error event while the write's status stays uncorrectable. An assertion failure stops the simulation, and the script then fails the run because the summary is incomplete.

.. list-table:: Data array checks (``make unit-ecc``, seed 1)
   :header-rows: 1

   * - check
     - checked
     - result
   * - write events
     - 45
     - pass
   * - scrub data event class
     - 6
     - pass
   * - scrub sends no data
     - 6
     - pass
   * - scrub error events
     - 8
     - pass
   * - scrub writes the corrected word back
     - 6
     - pass
   * - poisoned line scrub logs no uncorrectable word
     - 2
     - pass
   * - demand read after scrub
     - 12
     - pass
   * - set-op victim read
     - 4
     - pass
   * - set-op error source
     - 1
     - pass
   * - set-op wait bound (at most 18 cycles)
     - 5
     - pass
   * - tracker events under set-op traffic
     - 2
     - pass
   * - partial write over a corrected old line
     - 3
     - pass
   * - read through the hit op port
     - 4
     - pass
   * - kept victim read writes the corrected word back
     - 3
     - pass
   * - poisoned line read logs no uncorrectable word
     - 5
     - pass
   * - read-modify-write data event class
     - 76
     - pass
   * - read-modify-write error events
     - 61
     - pass
   * - poisoned read-modify-write logs no uncorrectable word
     - 7
     - pass
   * - read after a read-modify-write
     - 360
     - pass

Most of the run time goes to galois, which decodes about 58,000 patterns on two processes at 2 to 4 ms each. On the shared build machine, at a load average of 10 to 12 on eight cores, the whole script took between 2.2 and 3 minutes.

Synthesis
---------

A generic Yosys synthesis (``synth``, no technology mapping) gives the sizes below. The depth is the longest path in generic two-input gates between registers or ports.

.. list-table:: Generic synthesis
   :header-rows: 1

   * - module
     - cells
     - flip-flops
     - depth
   * - ``dorl_ecc_enc``
     - 1527
     - 0
     - 9
   * - ``dorl_ecc_syn``
     - 1705
     - 0
     - 14
   * - ``dorl_ecc_cor``
     - 6027
     - 1474
     - 19
   * - ``dorl_secded_enc`` (40 bits)
     - 99
     - 0
     - 5
   * - ``dorl_secded_dec`` (40 bits)
     - 256
     - 0
     - 10
