The units that own a shared resource state what happens where requests meet
on it, in the "Ordering" parts of `Sensor stream`_ (stream buffers and chirp
buffers), `Frame processing`_ (frame slots) and `Memory traffic`_ (the AXI
port). The register block adds the following.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A frame start of the head in the cycle of the write that sets
       ``COMMIT``, or before the set's check has finished
     - The frame runs with the active set. The commit stays pending and is
       decided at the next frame start, because only a checked set can be
       taken
   * - A write to a pending register or ``TBL_DATA`` while ``COMMIT`` is
       pending
     - Refused with PSLVERR, no effect
   * - A write to a pending register, ``TBL_DATA`` or ``COMMIT``, or a
       write of ``HEAD_ENABLE`` that starts the head, in the cycle in which a
       head in IDLE or HALTED refuses its commit
     - The write finds the commit pending and its check failed. A write to a
       pending register or ``TBL_DATA`` is refused with PSLVERR, and a write
       that sets ``COMMIT`` has no effect. The enable counts no passing
       commit, so it starts the head only with its active set and is refused
       when the head has none. A frame start never meets this refusal,
       because a head accepts frame starts only in RUN
   * - A write of ``HEAD_ENABLE`` that starts a head without an active set,
       once its pending set has passed the check
     - The enable takes the set. ``COMMIT`` bit 0 clears and the set is
       active from the cycle in which the head enters RUN, so its first frame
       start finds no commit pending. An enable before the check has finished
       finds no passing commit and is refused
   * - A ``TBL_DATA`` write and a frame start that makes the written bank
       busy
     - The write is checked against the bank state before the frame start
       takes effect. A write that was accepted completes before any stage of
       the new frame reads the table, because table reads of a frame start
       after its first channel-chirp has been buffered
   * - Soft reset and a fatal error of the same head in the same cycle
     - The fatal error wins: the head drains and then halts
   * - A write of ``HEAD_ENABLE`` that stops a head and a fatal error in the
       same cycle
     - The fatal error wins
   * - Two heads started in the same write whose windows overlap
     - Both enables are refused
   * - A write of ``RING_RD_PTR`` and a ring write of the same head
     - The order is free. Point output uses the value it sees when it
       allocates an entry, which can only make it more conservative
   * - A W1C write of ``STATUS`` and an event setting the same bit in the
       same cycle
     - The bit stays set
   * - An APB access and a reset of either domain
     - See `Clocks and resets`_. No access is repeated or invented
