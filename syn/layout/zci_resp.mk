# Response return floorplan

# Size the die for its 2,297 pins rather than for its cells
export CORE_UTILIZATION = 15
