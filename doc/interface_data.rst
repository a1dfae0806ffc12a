3.1 ECC code
------------

Every beat is one code word of a (72,64) single-error-correcting,
double-error-detecting Hsiao code. Code word ``b`` of a line is
``{check_b, line[64b+63:64b]}``, so data bit ``i`` of the word is line bit
``64b+i`` on beat bit ``i``, and check bit ``j`` is beat bit ``64+j`` on
lane 8.

Every data bit ``i`` (``i`` = 0 to 63) has an 8-bit column ``H[i]``. Check
bit ``j`` (``j`` = 0 to 7) is the XOR of every data bit whose column has bit
``j`` set, and the column of check bit ``j`` is ``1 << j``. The data columns
are the 56 values of weight 3 in increasing order, followed by the eight
smallest values of weight 5.

The table below lists ``H[i]`` in hexadecimal. Data bit ``i`` is found in the
row that contains it, under the column ``+(i mod 8)``.

.. list-table::
   :header-rows: 1

   * - Bits
     - +0
     - +1
     - +2
     - +3
     - +4
     - +5
     - +6
     - +7
   * - 0 to 7
     - ``07``
     - ``0B``
     - ``0D``
     - ``0E``
     - ``13``
     - ``15``
     - ``16``
     - ``19``
   * - 8 to 15
     - ``1A``
     - ``1C``
     - ``23``
     - ``25``
     - ``26``
     - ``29``
     - ``2A``
     - ``2C``
   * - 16 to 23
     - ``31``
     - ``32``
     - ``34``
     - ``38``
     - ``43``
     - ``45``
     - ``46``
     - ``49``
   * - 24 to 31
     - ``4A``
     - ``4C``
     - ``51``
     - ``52``
     - ``54``
     - ``58``
     - ``61``
     - ``62``
   * - 32 to 39
     - ``64``
     - ``68``
     - ``70``
     - ``83``
     - ``85``
     - ``86``
     - ``89``
     - ``8A``
   * - 40 to 47
     - ``8C``
     - ``91``
     - ``92``
     - ``94``
     - ``98``
     - ``A1``
     - ``A2``
     - ``A4``
   * - 48 to 55
     - ``A8``
     - ``B0``
     - ``C1``
     - ``C2``
     - ``C4``
     - ``C8``
     - ``D0``
     - ``E0``
   * - 56 to 63
     - ``1F``
     - ``2F``
     - ``37``
     - ``3B``
     - ``3D``
     - ``3E``
     - ``4F``
     - ``57``

Every column has odd weight, so a single-bit error gives an odd syndrome and
a double-bit error a non-zero even syndrome.

3.2 Decoding
------------

The syndrome is the received check byte XOR the check byte recomputed from
the received data. Each code word is decoded on its own, with the outcomes
listed in the following table.

.. list-table::
   :header-rows: 1

   * - Syndrome
     - Outcome
     - Returned data
     - Result
   * - 0
     - No error
     - As received
     - Clean
   * - Equal to ``H[i]``
     - Single error in data bit ``i``
     - Data bit ``i`` inverted
     - Correctable
   * - One bit set
     - Single error in a check bit
     - As received
     - Correctable
   * - Any other value
     - Uncorrectable
     - As received
     - Uncorrectable

A line raises one error event when any of its eight code words is
correctable or uncorrectable. The event is logged with the syndrome of the
lowest-numbered such code word and is marked uncorrectable when any word is.
Lines forwarded from the write queue are decoded in the same way as lines
read from DRAM, so a forward of a poisoned line reports uncorrectable errors.
A line read by a command that was lost in an alert is decoded but neither
returned nor reported.

3.3 Poison check code
---------------------

The poison check code of a code word is its correct check byte XOR ``03``.
A merged line whose old line held an uncorrectable word is written with the
poison check code in all eight code words, so the syndrome of every word is
``03`` and every later read of the line reports all eight words
uncorrectable. The data bytes of such a line are merged as usual, with the
uncorrectable words of the old line taken as received. Note that a poisoned
word that takes a further single-bit error has a syndrome of ``03`` XOR the
column of the failing bit, which can decode as a correctable error.

A patrol scrub writeback is a partial write with no strobe set, so it writes
back the corrected old line.

3.4 Data bus inversion
----------------------

Write DBI is enabled by ``wr_dbi`` and read DBI by ``rd_dbi``, both in the
feature register. The rule applies to each of the 72 bytes of a burst, check
bytes included, as shown in the table below. DBI_n is active low.

.. list-table::
   :header-rows: 1

   * - Direction
     - Enable
     - Byte on the bus
     - DBI_n
   * - Write
     - Set, byte with five or more zero bits
     - Inverted
     - 0
   * - Write
     - Set, byte with four or fewer zero bits
     - Unchanged
     - 1
   * - Write
     - Clear
     - Unchanged
     - 1
   * - Read
     - Set
     - Inverted back when DBI_n is 0
     - Input
   * - Read
     - Clear
     - Used as received
     - Ignored

Inversion is undone before the ECC decoder, so the code always covers the
non-inverted data.

3.5 Data timing limits
----------------------

Counted from the controller cycle ``c`` of a command on the DFI (section
2.4), write data is driven ``W = (wr_phase + phy_wrlat) / 4`` cycles later,
and read data returns ``R = (rd_phase + rddata_en) / 4 + phy_rdlat`` cycles
later. The controller expects ``dfi_rddata_valid_i`` on all four phases in
exactly cycle ``c + R`` of each RD and at no other time. Read data that
arrives early, late or on only some phases is a fatal configuration error.
The data paths support the PHY settings that meet the limits below.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Limit
     - Reason
   * - ``W``
     - At least 2
     - The write data buffer is read after the command, two cycles ahead of
       the data
   * - ``R``
     - At least ``W + 2``
     - A forwarded line must reach the forward buffer before its return slot
   * - ``R - W``
     - At most 15
     - The forward buffer holds 16 lines
