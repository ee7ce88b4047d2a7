Shared primitives
=================

The primitives in ``rtl/common`` are used by every unit. Each has a checker in ``rtl/checkers`` that is
bound to every instance in the simulation build. All of them use the synchronous active-low reset
``rst_n`` for control state only. Storage is never reset.

FIFO
----

``tdm_fifo`` is a flop FIFO with a valid-ready handshake on both sides.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Parameter
     - Meaning
   * - ``WIDTH``
     - word width, used when ``T`` is not given
   * - ``T``
     - word type, any packed type (``logic [WIDTH-1:0]`` by default)
   * - ``DEPTH``
     - number of words, 1 or more, of any value
   * - ``FWFT``
     - 1 (default) shows the head word on ``out_data`` while ``out_valid`` is asserted. 0 registers the
       output: ``out_data`` shows the word taken by a transfer from the cycle after that transfer until
       the next transfer.
   * - ``HEAD_REGISTER``
     - 0 (default) reads the head word from the storage through a select by the read pointer. 1, which
       needs ``FWFT`` 1, holds the head word in a register of its own, so ``out_data`` comes straight from
       a flop and ``out_ready`` only drives the last select in front of it.

``in_ready`` is asserted while fewer than ``DEPTH`` words are held, and ``out_valid`` while at least one is
held. Both come from the count register, so neither depends on the other side in the same cycle. A push
into a full FIFO is not possible, even with a pop in the same cycle. ``count`` gives the number of words
held. A FIFO of more than 4,096 bits stops elaboration with an error, because such an array must use the
RAM wrapper.

With ``HEAD_REGISTER`` 1 the register is loaded with the word pushed into an empty FIFO, with the next
stored word on a pop, or with the pushed word when the last word leaves in the same cycle. The FIFO then
gives the same ``in_ready``, ``out_valid``, ``count`` and ``out_data`` in every cycle as with 0. The only
exception lies between a reset and the first push after it, while ``out_valid`` is low. The register
then keeps an older word, where the select shows entry 0 of the storage.

The checker asserts that the count never exceeds ``DEPTH``, that there is no push when full and no pop
when empty, that ``in_ready``, ``out_valid`` and ``count`` agree and follow the transfers, that a stalled
head word is held, and that words leave in order.

Elastic buffer
--------------

``tdm_elastic`` is a two-entry elastic buffer with the same ports as the FIFO, less ``count``. It passes one
word per cycle while the output is taken, with one cycle of latency. ``in_ready`` and ``out_valid`` come
from registers, so it breaks every combinational path between its two sides. It is the buffer between
pipeline stages. Its checker asserts the handshake rules, the full throughput and the order of words.

RAM wrapper
-----------

``tdm_ram_sp`` is a one-port RAM of ``DEPTH`` words of ``WIDTH`` bits.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Port
     - Meaning
   * - ``en``
     - access in this cycle
   * - ``we``
     - with ``en``, write ``wdata`` to ``addr``. Without ``we``, read ``addr``.
   * - ``rdata``
     - the word read, valid in the cycle after the read. It holds until the next read in the flop model
       and in the macro models, but a macro may change it on a write, so read it only in the cycle after
       its read.

Contents are not reset, so a word must be written before it is read. An array of 4,096 bits or fewer is
always built from flops. In the build with ``TDM_RAM_MACROS`` defined, a larger array is tiled from the
ASAP7 fakeram macro that ``MACRO_DEPTH`` and ``MACRO_WIDTH`` name, for example 256 and 64 for
``fakeram_256x64``. The tiles cover the width in columns and the depth in rows, selected by the upper
address bits. Unused bits of the last column are written as zeros. A shape that is not one of the
available macros stops elaboration with an error. Because no macro has a write mask, a memory that needs
parity beside its data must list the macro shapes for both.

The behavioural macro models in ``rtl/common/tdm_fakeram_models.sv`` are for simulation of the mapped
build only and are not part of the shipped file list.

Stream checker
--------------

``tdm_stream_checker`` checks any valid-ready handshake. Bind it to a module that carries the handshake,
naming its signals:

.. code-block:: systemverilog

   bind tdm_out tdm_stream_checker #(
     .WIDTH($bits(tdm_pkg::tdm_llr_t))
   ) u_llr_in_checker (
     .clk(clk),
     .rst_n(rst_n),
     .valid(llr_in.valid),
     .ready(llr_in.ready),
     .data(llr_in.data)
   );

Give the width by type, because slang refuses ``$bits`` of a hierarchical name such as ``llr_in.data``.
It asserts that a stalled word stays valid and unchanged, that ``valid`` and ``ready`` are known, and that
``data`` is known while valid. With ``CHECK_RESET`` set (the default), it also asserts that no transfer
takes place from the second cycle of reset on.
