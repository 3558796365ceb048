# ============================================================================
# reset_loads.ys : reset nets reach asynchronous flop pins only
# ============================================================================

# Runs after the checks of elab_check.ys, on the same synthesis view. The
# design is flattened, so a reset net is one net from its flop to every pin
# that it reaches. No processes are left, so every flop is a cell here, and
# opt_clean removes the unused conditions of the reset branches.

hierarchy -check -top dk_dsp
select -assert-none p:*
flatten
opt_clean

# ============================================================================
# Reset nets
# ============================================================================

# nets on an asynchronous pin, split to single bits
select -set async_flops t:$adff t:$adffe t:$aldff t:$aldffe t:$dffsr t:$dffsre
select -set reset_nets @async_flops %ci1:+$adff[ARST]:+$adffe[ARST]:+$aldff[ALOAD]:+$aldffe[ALOAD]:+$dffsr[SET,CLR]:+$dffsre[SET,CLR] @async_flops %d
splitnets @reset_nets
select -set reset_nets @async_flops %ci1:+$adff[ARST]:+$adffe[ARST]:+$aldff[ALOAD]:+$aldffe[ALOAD]:+$dffsr[SET,CLR]:+$dffsre[SET,CLR] @async_flops %d

# the reset input and the synchronized reset at least
select -list @reset_nets
select -assert-min 2 @reset_nets

# ============================================================================
# Loads
# ============================================================================

# Any cell that takes a reset net on another pin uses the reset as data. The
# log lists each such cell with its source line.
select -set data_loads @reset_nets %co1:-$adff[ARST]:-$adffe[ARST]:-$aldff[ALOAD]:-$aldffe[ALOAD]:-$dffsr[SET,CLR]:-$dffsre[SET,CLR] w:* %d
dump @data_loads
select -assert-none @data_loads

# no output port carries a reset net
select -assert-none @reset_nets %a o:* %i
