# Register unit floorplan

# Spread the register read and log muxes, whose wide fan-in left the detailed
# router with thousands of overlaps at the default density
export CORE_UTILIZATION = 25
export PLACE_DENSITY    = 0.40
