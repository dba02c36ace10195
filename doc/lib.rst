Leaf modules: streams and memories
==================================

Every unit builds its queues, pipeline slices and memories from the modules in rtl/lib, listed in rtl/lib/lib.f. Memories larger than 4,096 bits are mapped onto the ASAP7 fakeram and fakeregfile macros, whose simulation models are in rtl/lib/macros and listed in rtl/lib/macros/macros.f. A simulation needs both lists. The arithmetic modules of rtl/lib are specified in the leaf module numerics.

Stream modules
--------------

fi_fifo and fi_reg_slice use the same valid/ready handshake. A word moves in every cycle in which valid and ready are both high, and an offered word with its data must stay unchanged until it is taken. Both modules keep s_ready and m_valid low while aresetn is low and in the first cycle after it rises, and a reset empties them.

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Function
   * - s_valid, s_ready, s_data[WIDTH-1:0]
     - in, out, in
     - Input stream
   * - m_valid, m_ready, m_data[WIDTH-1:0]
     - out, in, out
     - Output stream
   * - count[DEPTH_LOG2:0]
     - out
     - fi_fifo only. Number of words held, from 0 to ``2^DEPTH_LOG2``.

FIFO
~~~~

fi_fifo #(WIDTH = 32, DEPTH_LOG2 = 4) is a first-word-fall-through FIFO of exactly ``2^DEPTH_LOG2`` words, with DEPTH_LOG2 of at least 1. A word pushed into an empty FIFO is offered on m_data in the next cycle. One push and one pop can happen in every cycle. s_ready is registered and is low exactly when count equals the depth, so it does not depend on m_ready in the same cycle, and a full FIFO takes a new word in the cycle after a pop. count rises by one for a push, falls by one for a pop, and is unchanged when both or neither happen.

Storage is in flops when ``WIDTH * 2^DEPTH_LOG2`` is at most 4,096 bits. Larger FIFOs keep their words in fi_ram_1r1w and prefetch into a two-entry output queue of flops. A read is issued only when its word is sure to find room in that queue one cycle later. A word pushed while the memory is empty goes straight to the queue, behind a word still being read, so the queue never runs dry while the memory holds words. The behavior at the ports is the same for both kinds of storage, and m_valid is high in every cycle in which count is not zero.

Register slice
~~~~~~~~~~~~~~

fi_reg_slice #(WIDTH = 32) registers the forward path (m_valid, m_data) and the backward path (s_ready) with a one-word skid buffer. A word takes one cycle to pass, and the slice passes one word per cycle while m_ready stays high. s_ready falls in the cycle after a word was taken into the skid buffer and rises in the cycle after the skid buffer empties.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Ports
   * - fi_ram_sp #(WIDTH, DEPTH, ADDR_W)
     - aclk, en, we, addr[ADDR_W-1:0], wdata[WIDTH-1:0], rdata[WIDTH-1:0]
   * - fi_ram_1r1w #(WIDTH, DEPTH, ADDR_W)
     - aclk, wr_en, wr_addr, wr_data, rd_en, rd_addr, rd_data

The defaults are WIDTH = 32, DEPTH = 1024 and ADDR_W = 10. ADDR_W must cover DEPTH, and an access at an address of DEPTH or above has no defined effect. Neither memory is reset, and its contents are undefined until written.

The one-port memory performs one access per cycle in which en is high:

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - en
     - we
     - Effect, and rdata in the next cycle
   * - 1
     - 0
     - Read. rdata is the word at addr.
   * - 1
     - 1
     - Write of wdata at addr. rdata is the word that was at addr before the write (read-first).
   * - 0
     - x
     - No access. rdata keeps its value.

The 1R1W memory writes wr_data at wr_addr in every cycle with wr_en high and reads in every cycle with rd_en high. rd_data is valid in the next cycle and keeps its value while rd_en is low. A read of the address being written in the same cycle returns the old word.

Mapping
~~~~~~~

A memory of at most 4,096 bits is built from flops. A larger one is tiled onto one macro type, repeated in width and depth. The macro is chosen at elaboration by a constant function that takes the type with the fewest unused bits, then the one with fewer macros, then the lower number in the list below. The write data is padded with zeros to a whole number of macros, the low address bits address every macro, the high bits select one row of macros, and only that row is enabled. The row of the last read is registered and selects the read data, so rdata comes straight from the macro outputs through one multiplexer.

.. list-table::
   :header-rows: 1
   :widths: 15 40 45

   * - Number
     - fi_ram_sp (fakeram7, one port)
     - fi_ram_1r1w (fakeregfile, 1R1W)
   * - 0
     - 2048x39
     - 128x64
   * - 1
     - 256x256
     - 64x64
   * - 2
     - 256x32
     - 32x46
   * - 3
     - 256x34
     -
   * - 4
     - 128x64
     -
   * - 5
     - 64x256
     -
   * - 6
     - 64x21
     -
   * - 7
     - 64x25
     -
   * - 8
     - 64x28
     -

The unit test checks the choice for these cases:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Memory (width x depth)
     - Macro
     - Macros (columns x rows)
   * - one-port 32 x 1024
     - fakeram7_256x32
     - 4 (1 x 4)
   * - one-port 128 x 3276
     - fakeram7_256x32
     - 52 (4 x 13)
   * - one-port 39 x 2048
     - fakeram7_2048x39
     - 1
   * - one-port 256 x 32
     - fakeram7_64x256
     - 1
   * - one-port 300 x 100
     - fakeram7_64x25
     - 24 (12 x 2)
   * - one-port 20 x 300
     - fakeram7_64x21
     - 5 (1 x 5)
   * - 1R1W 64 x 128
     - fakeregfile_128x64
     - 1
   * - 1R1W 128 x 3276
     - fakeregfile_128x64
     - 52 (2 x 26)
   * - 1R1W 46 x 100 and 70 x 200
     - fakeregfile_32x46
     - 4 (1 x 4) and 14 (2 x 7)

The 1R1W memory has true random access in both ports at any size because it is built only from register-file macros, which have a read port and a write port of their own. It is never built from pairs of one-port macros. The cost is that the register files are small, so a large 1R1W memory needs many of them (52 for a 3,276-word page of 128 bits). Where the access pattern allows it, an array of that size is better built from one-port memories, for example with two samples packed in each word of a memory that is read and written at the sample rate. No mapping mixes macro types, so an array just above a macro size wastes up to one row of macros.

Macro models
~~~~~~~~~~~~

The platform provides LEF and Liberty views of the macros but no simulation model, so rtl/lib/macros holds one behavioral model per macro, with the pin names of the LEF. Each model carries the ``(* blackbox *)`` attribute. Yosys therefore keeps the macros as black boxes while reading the same file list that Verilator simulates, and no separate list is needed for synthesis.

The models assume active-high enables and follow the behavior the wrappers rely on:

* fakeram7: an access when ce_in is high, a write when we_in is also high, rd_out the old word at addr_in after every access, and rd_out held while ce_in is low
* fakeregfile: a write when wen_in is high of the bits whose wmask_in bit is set, a read when ren_in is high, the old word for a read of the address being written, and rdata_out held while ren_in is low

The wrappers tie wmask_in high, so no write mask is used. Both clocks of a register file are connected to aclk.
