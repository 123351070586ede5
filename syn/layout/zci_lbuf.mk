# Line buffer floorplan

# Spread the strobe and error flag logic, which left the detailed router with
# 25,312 violations after its first pass at the default density
export CORE_UTILIZATION = 25
export PLACE_DENSITY    = 0.40
