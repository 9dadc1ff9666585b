Stream FIFO
-----------

``tba_fh_cdc`` carries the stream into the core clock through 32 entries of
``fh_beat_t`` (76 bits: the 64 data bits, TKEEP, TLAST, TUSER and the sof and
cut flags) in ``tba_ram_2c``, a flop array written on ``i_fh_clk`` and read
asynchronously by the core side. Each side keeps a 6-bit binary pointer and
its gray copy, and the gray copy crosses to the other side through
``tba_sync``. Full is the gray compare against the read pointer with the two
top bits inverted, empty the plain compare against the write pointer. The
pointers cross with three stages, one more than the handshake levels below,
so a side always sees the other side stop before it sees that side's pointer
fall back to zero.

Stream side
~~~~~~~~~~~

The port goes into an input register first, so every port input loads one
flop and the write decision works on registered values. ``at_sof_r`` follows
TLAST of every valid beat whether the side runs or not, so the side always
knows where the next frame starts, also across a reset of the core side
alone. A beat is written when it starts a frame while the side runs, or when
it continues a frame that is being taken. Each entry carries its own sof
flag, and the core side reads frame boundaries from it.

A beat that finds the FIFO full ends the intake of its frame. A cut mark
(cut set, user 1) is written as soon as there is room, and no frame starts
while the mark waits, so a frame whose first beat arrives in that time is
dropped whole and never reaches the core side. A first beat that finds the
FIFO full gives a mark with no frame in progress, which the interface leaves
out of its counter sum. A mark never shares a write cycle with a beat.

Core side
~~~~~~~~~

The core side reads one entry per cycle into a single output register with
valid and ready toward the parser. It reads only while it runs and ran in
the cycle before as well. ``o_valid`` is ANDed with ``i_rst_n``, so nothing
is offered in a reset cycle.

``in_frame_r`` records that a frame's first beat has gone out and its last
has not. When the core side stops running inside such a frame, because the
stream side went down, the entries still in the FIFO are discarded with the
pointer and a reset mark (cut set, user 0) goes out before anything else.
The parser counts it in FH_CORRUPT. A frame whose first beat had not gone
out yet is simply lost and is counted nowhere. A reset of the core side
clears the mark logic with the rest of its state, so no mark follows it.

Run handshake
~~~~~~~~~~~~~

Each side drives an up level and an echo. The echo is the other side's up
level as this side last sampled it. After its own reset a side holds its up
level low until the other side's echo of that level, seen through its own
synchronizer, shows it down. The other side has then seen it stop and has
cleared its pointer, so the restart is acknowledged. Both echo synchronizers
reset to one, so only an echo sampled after the side's own reset counts. We
chose this over a plain exchange of run levels because a side whose clock
stopped during the other side's reset would otherwise come up on its last,
stale view of that side.

A side runs while its own up level and the other side's synchronized up
level are both high, and its pointer is held at zero in every cycle it does
not run. A running side stops only for the other side's up level, never for
its echo.

After its own reset a side comes up four edges of its own clock after the
reset ends at the earliest: two synchronizer stages for the echo, the
register that notes it low, and the up register. The other side runs once
its own two-stage synchronizer shows the new level, and a beat also passes
the stream side's input register. Every frame that starts inside this
blackout is dropped whole without reaching the core side. The interface
allows at most 8 cycles of each clock before frames are taken again, and the
unit testbench fails a run that loses a frame starting after that bound.

The minimum reset length of 8 cycles of the slower clock is what brings the
other side's echo down before the reset ends. A shorter reset of the core
side can let it come up on an echo from before the stream side saw the
reset, and read an entry that the restarted stream side then writes again.

``o_running`` (FH_STATUS bit 0 with ENABLE) is the core side's run flag ANDed
with the stream side's echo of the core side's up level.

Crossing paths
~~~~~~~~~~~~~~

Three kinds of path cross: the gray pointers, the up and echo levels, and
the entry word from the flop array into the output register. All three carry
a maximum delay of one ``i_clk`` period in ``syn/tba.sdc``, with no hold
check between the clocks. The entry path needs no clock relation because an
entry is read only after the write pointer that covers it has passed the
three-stage synchronizer. In synthesis the unit's latest path is no
crossing but runs from ``i_rst_n`` through the read enable into the load of
the output register.

Synthesis counts 2,662 flops in the unit, 2,432 of them the entry array
(``make synth-tba_fh_cdc``).
