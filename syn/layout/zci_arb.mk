# Arbiter floorplan

# Size the die for its 3,040 pins rather than for its cells
export CORE_UTILIZATION = 25
