The core domain (``clk``, ``rst_n``) holds every register, engine and the AXI
master. The APB domain (``pclk``, ``presetn``) holds only the APB side of the
register bridge. Each reset is asserted asynchronously and released
synchronously inside the block. Each reset must be held low for at least four
cycles of both clocks.

.. list-table::
   :header-rows: 1

   * - Event
     - Behaviour
   * - Core reset alone
     - TREADY of every stream is low, the AXI master issues nothing, and
       every APB access completes with PSLVERR and no effect within six
       ``pclk`` cycles. An access that starts while the release is still
       crossing into the APB domain waits and is carried out normally. All
       registers, tables, slots and counters return to their reset values.
       The AXI interconnect behind the master must be reset together with
       the core, because an AXI master cannot abandon transactions in flight
   * - APB reset alone
     - The core keeps running with its configuration. An access that had
       already reached the core completes there and its response is
       discarded. No access is repeated or invented
   * - First APB access after either reset
     - Is carried out normally. ``PREADY`` may stay low for a few cycles
       while the bridge's two sides agree again

The bridge carries one access at a time by a toggle handshake. Each side
ignores the other while it sees the other in reset. The reset level of each
side reaches the other through a synchronizer that asserts at once and
releases after two cycles, and the request toggle passes through four
synchronizer stages, two more than the reset level, so a toggle that changed
because of a reset is never seen before the reset itself. After a core reset
the core side takes its reference from the synchronized request toggle before
it reports itself ready. After an APB reset the core side takes its reference
again when it sees the APB side leave reset.
