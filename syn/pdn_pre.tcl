# Whole-engine power grid hook

# Leave the power grid out. The whole engine is placed only to estimate its
# wires, and the grid generator stopped on a narrow channel between RAM
# macro shelves (PDN-0179) that a layout would floorplan away.
rename pdngen {}
proc pdngen {args} {
  puts "floorplan: power grid left out of the whole engine's timing placement"
}
