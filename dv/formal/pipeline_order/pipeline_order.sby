# Vector order from the y input through the LLR unit, at two antennas, 16-QAM
# and K up to 16 (the smallest build with K=16 halves). Admission is free: y
# valid, the prior stream, the APRIORI bit of each packet, bank states, credit
# returns and resets are free inputs, and the contexts hold any K mode, AUTO
# included. The code at the head of the rotator's code queue is free, so an
# AUTO vector's K (the one that code selects by the bank's cut and T4) changes
# freely from vector to vector, and a K=16 vector takes two slots.
# The order task proves valid, half and K=16 at every chain position and
# the LLR unit's output against the admission, and the full K at the
# rotator's output, unbounded. The tags, which carry the K mode and the AUTO
# flag and, out of the LLR unit, the tuser K code, link the rest. The tags task
# proves the tags link by link by k-induction of depth 25, which is
# unbounded too: the longest link is a layer stage of layer_lat(16) clocks,
# 23 with the sorting network, and every register on a link is filled from
# the link's input within that window. A tag holds the vector's bank, place,
# last and fault flags and its pilot mark and codes. Each packet's PILOT bit
# is free, so the mark and codes of a y beat are followed from the framer to
# the rotator in stream order, and from the rotator to the LLR unit in the
# detection order of the permutation read with the vector, which the LLR
# unit reduces to its pilot flag.
# The prior task proves, unbounded, that the prior FIFO offers the framed
# priors once and in order with their fault flags, that a vector of an
# APRIORI packet is admitted with the prior at the FIFO head and that a prior
# is taken with no other vector.
# The place task proves by k-induction that a vector of an APRIORI packet is
# admitted with the prior framed for its own packet, tone and symbol. The
# harness numbers the size pushes, and the source writes each used prior
# beat's packet, symbol and tone into its data, so the check reads the entry
# that the FIFO really holds at its head. The lemmas say that both size
# queues hold the pushed packets in order, that each framer counts within its
# packet's sizes, and that, from the place of the next APRIORI vector to be
# admitted, the prior FIFO holds the places that follow and the prior framer
# stands at the next one. They are inductive in one step. Depth 8 lets the
# base case reach a lost prior beat (6 steps) and a dropped FIFO entry (8
# steps) as real counterexamples. place_cover reaches a used prior past the
# first tone and symbol, the next packet's first prior waiting behind a
# packet's last one, and an ordinary vector admitted while priors of a later
# packet wait.
# The arithmetic is cut. The metric units, the sorter's merge nodes and the
# LLR minimum and scaling units are black boxes turned into free values, the
# rotator's z and saturation flag are free, and every layer stage and the LLR
# unit take a free path list. Valid, half and the sideband do not depend on
# these values, and a cut only adds behaviours, so the proof holds uncut.
# Memories and flip-flops are split into bits before prep, so that the
# arithmetic left behind (products, noise terms, list updates) is dropped
# early as unused.
[tasks]
order
tags
prior
place places
place_cover places

[options]
order: mode prove
tags: mode prove
tags: depth 25
prior: mode prove
place: mode prove
place: depth 8
place_cover: mode cover
place_cover: depth 16

[engines]
order: abc pdr
tags: smtbmc yices
prior: abc pdr
place: smtbmc bitwuzla
place_cover: smtbmc bitwuzla

[script]
order: read_slang --unroll-limit=100000 -D SYNTHESIS -G TAG_CHECKS=0 -G PRIOR_CHECKS=0 -G PLACE_CHECKS=0 -G N_ANT=2 -G QAM_MAX=1 -G KMAX=16 --blackboxed-module ank_mcu_u --blackboxed-module ank_mcu_scale --blackboxed-module ank_mcu_region --blackboxed-module ank_mcu_order --blackboxed-module ank_mcu_branch --blackboxed-module ank_merge --blackboxed-module ank_llr_min --blackboxed-module ank_llr_scale --blackboxed-module ank_mcu_prior --blackboxed-module ank_sortnet --top fv_pipeline_order ank_pkg.sv ank_order_table.sv ank_frame.sv ank_ingest_y.sv ank_ingest_p.sv ank_rotate_phase.sv ank_rotate.sv ank_mcu_scale.sv ank_mcu_region.sv ank_mcu_order.sv ank_mcu_branch.sv ank_mcu_u.sv ank_mcu_prior.sv ank_mcu.sv ank_sortnet.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv ank_paths.sv ank_layer_rrot_low.sv ank_layer_rrot_high.sv ank_layer_rrot.sv ank_pilot_tap_pq.sv ank_pilot_tap.sv ank_layer.sv ank_llr_min.sv ank_llr_scale.sv ank_llr.sv fv_pipeline_order.sv
tags: read_slang --unroll-limit=100000 -D SYNTHESIS -G ORDER_CHECKS=0 -G PRIOR_CHECKS=0 -G PLACE_CHECKS=0 -G N_ANT=2 -G QAM_MAX=1 -G KMAX=16 --blackboxed-module ank_mcu_u --blackboxed-module ank_mcu_scale --blackboxed-module ank_mcu_region --blackboxed-module ank_mcu_order --blackboxed-module ank_mcu_branch --blackboxed-module ank_merge --blackboxed-module ank_llr_min --blackboxed-module ank_llr_scale --blackboxed-module ank_mcu_prior --blackboxed-module ank_sortnet --top fv_pipeline_order ank_pkg.sv ank_order_table.sv ank_frame.sv ank_ingest_y.sv ank_ingest_p.sv ank_rotate_phase.sv ank_rotate.sv ank_mcu_scale.sv ank_mcu_region.sv ank_mcu_order.sv ank_mcu_branch.sv ank_mcu_u.sv ank_mcu_prior.sv ank_mcu.sv ank_sortnet.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv ank_paths.sv ank_layer_rrot_low.sv ank_layer_rrot_high.sv ank_layer_rrot.sv ank_pilot_tap_pq.sv ank_pilot_tap.sv ank_layer.sv ank_llr_min.sv ank_llr_scale.sv ank_llr.sv fv_pipeline_order.sv
prior: read_slang --unroll-limit=100000 -D SYNTHESIS -G ORDER_CHECKS=0 -G TAG_CHECKS=0 -G PLACE_CHECKS=0 -G N_ANT=2 -G QAM_MAX=1 -G KMAX=16 --blackboxed-module ank_mcu_u --blackboxed-module ank_mcu_scale --blackboxed-module ank_mcu_region --blackboxed-module ank_mcu_order --blackboxed-module ank_mcu_branch --blackboxed-module ank_merge --blackboxed-module ank_llr_min --blackboxed-module ank_llr_scale --blackboxed-module ank_mcu_prior --blackboxed-module ank_sortnet --top fv_pipeline_order ank_pkg.sv ank_order_table.sv ank_frame.sv ank_ingest_y.sv ank_ingest_p.sv ank_rotate_phase.sv ank_rotate.sv ank_mcu_scale.sv ank_mcu_region.sv ank_mcu_order.sv ank_mcu_branch.sv ank_mcu_u.sv ank_mcu_prior.sv ank_mcu.sv ank_sortnet.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv ank_paths.sv ank_layer_rrot_low.sv ank_layer_rrot_high.sv ank_layer_rrot.sv ank_pilot_tap_pq.sv ank_pilot_tap.sv ank_layer.sv ank_llr_min.sv ank_llr_scale.sv ank_llr.sv fv_pipeline_order.sv
places: read_slang --unroll-limit=100000 -D SYNTHESIS -G ORDER_CHECKS=0 -G TAG_CHECKS=0 -G PRIOR_CHECKS=0 -G N_ANT=2 -G QAM_MAX=1 -G KMAX=16 --blackboxed-module ank_mcu_u --blackboxed-module ank_mcu_scale --blackboxed-module ank_mcu_region --blackboxed-module ank_mcu_order --blackboxed-module ank_mcu_branch --blackboxed-module ank_merge --blackboxed-module ank_llr_min --blackboxed-module ank_llr_scale --blackboxed-module ank_mcu_prior --blackboxed-module ank_sortnet --top fv_pipeline_order ank_pkg.sv ank_order_table.sv ank_frame.sv ank_ingest_y.sv ank_ingest_p.sv ank_rotate_phase.sv ank_rotate.sv ank_mcu_scale.sv ank_mcu_region.sv ank_mcu_order.sv ank_mcu_branch.sv ank_mcu_u.sv ank_mcu_prior.sv ank_mcu.sv ank_sortnet.sv ank_merge.sv ank_sort_halves.sv ank_sorter.sv ank_paths.sv ank_layer_rrot_low.sv ank_layer_rrot_high.sv ank_layer_rrot.sv ank_pilot_tap_pq.sv ank_pilot_tap.sv ank_layer.sv ank_llr_min.sv ank_llr_scale.sv ank_llr.sv fv_pipeline_order.sv
hierarchy -top fv_pipeline_order
cutpoint -blackbox
cutpoint w:u_rotate.z_nxt w:u_rotate.zsat_nxt
memory_map
opt_clean -purge
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce
opt_clean -purge
prep -top fv_pipeline_order

[files]
rtl/ank_pkg.sv
rtl/ank_order_table.sv
rtl/ank_frame.sv
rtl/ank_ingest_y.sv
rtl/ank_ingest_p.sv
rtl/ank_rotate_phase.sv
rtl/ank_rotate.sv
rtl/ank_mcu_scale.sv
rtl/ank_mcu_region.sv
rtl/ank_mcu_order.sv
rtl/ank_mcu_branch.sv
rtl/ank_mcu_u.sv
rtl/ank_mcu_prior.sv
rtl/ank_mcu.sv
rtl/ank_sortnet.sv
rtl/ank_merge.sv
rtl/ank_sort_halves.sv
rtl/ank_sorter.sv
rtl/ank_paths.sv
rtl/ank_layer_rrot_low.sv
rtl/ank_layer_rrot_high.sv
rtl/ank_layer_rrot.sv
rtl/ank_pilot_tap_pq.sv
rtl/ank_pilot_tap.sv
rtl/ank_layer.sv
rtl/ank_llr_min.sv
rtl/ank_llr_scale.sv
rtl/ank_llr.sv
dv/formal/pipeline_order/fv_pipeline_order.sv
