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
       every APB access completes with PSLVERR and no effect after at most
       six wait states (eight ``pclk`` cycles from ``PSEL`` to the
       ``PREADY`` cycle) once the reset has been asserted for three
       ``pclk`` cycles. When ``presetn`` is released during a core reset,
       an access whose setup phase falls in the first three ``pclk`` cycles
       after the release may take up to two more wait states. An access that
       the core had already carried out when the reset was asserted may still
       complete with its own response. An
       access that starts while the release is still
       crossing into the APB domain waits and is carried out normally. All
       registers, tables, slots and counters return to their reset values.
       The AXI interconnect behind the master must be reset together with
       the core, because an AXI master cannot abandon transactions in flight
   * - APB reset alone
     - The core keeps running with its configuration. An access that had
       already reached the core completes there and its response is
       discarded. No access is repeated or invented
   * - First APB access after either reset
     - Is carried out normally, also when its setup phase is on the bus in
       the cycle in which ``presetn`` is released. ``PREADY`` may stay low
       for a few cycles while the bridge's two sides agree again

The bridge carries one access at a time by a toggle handshake. Each side
ignores the other while it sees the other in reset, and it sees the other's
reset only as data. A flip-flop of the other side that the other reset clears
reaches it through a two-stage synchronizer of its own clock that its own
reset clears, so the other side's reset is seen two or three cycles after it
is asserted, and only on the receiving clock's edges. The request toggle
passes through four synchronizer stages, two more than the APB reset level.
The acknowledge toggle passes through three, one more than the core reset
level, which the APB side checks first. A toggle that changed because of a
reset is therefore never taken before the reset itself. The payload of a
request and the core's response to it have no reset and hold their value
while the other side may sample them. After a
core reset the core side takes its reference from the synchronized request
toggle before it reports itself ready. After an APB reset the core side takes
its reference again when it sees the APB side leave reset, and the APB side
takes an access whose setup phase fell in the two cycles of the release from
its access phase.
