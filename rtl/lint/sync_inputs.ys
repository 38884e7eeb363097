# =============================================================================
# sync_inputs.ys
# Synchronizer inputs and the cells that drive them
# =============================================================================

# The build is read before this script and the selection is written after it

# Keep the leaf synchronizers, flatten the rest
hierarchy
setattr -mod -set keep_hierarchy 1 lhs_sync* lhs_reset_sync*
flatten
opt_clean

# Synchronizer cells, their input nets and the drivers of those nets
select -set syncs t:lhs_sync* t:lhs_reset_sync* %u
select -set inputs t:lhs_sync* %ci1:+[d_i] t:lhs_reset_sync* %ci1:+[rst_ni] %u w:* %i
select @syncs @inputs %ci1 %u
