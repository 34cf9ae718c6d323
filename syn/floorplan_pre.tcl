# Whole-engine floorplan hook

# Skip the resizer's dead logic pass. It looks up the driver of every net
# through a scan of the net's pins, so the unbuffered reset net of about
# 290,000 flops makes it quadratic (still running after 40 minutes), and
# synthesis has already removed logic without loads.
rename eliminate_dead_logic {}
proc eliminate_dead_logic {} {
  puts "floorplan: dead logic pass skipped for the whole engine"
}
