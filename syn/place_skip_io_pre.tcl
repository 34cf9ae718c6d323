# Whole-engine hook before the placement without pins

# Run only the initial placement here. This placement only gives the pin
# placer cell positions to pull pins toward, and a full one of the whole
# engine would take as long as the real placement that follows.
rename global_placement mdo_global_placement
proc global_placement {args} {
  mdo_global_placement -skip_nesterov_place {*}$args
}
