// Midpoint point of the bandwidth regulation unit test (+define+AXL_MIDPOINT): no extra files
