# Hold repair past the flow's buffer cap
#
# The ports' minimum delays count from the clock's source, so once the tree is
# in, every path from an input of the wide memory port needs over 300 ps of
# hold padding. The flow's own repair stops at a cap of a fifth of the cells
# in hold buffers and leaves such ends for global routing, whose repair then
# runs into its cap too. This pass finishes the padding after the clock tree.
repair_timing -hold -max_buffer_percent 50
detailed_placement
check_placement -verbose
