// Midpoint point of the bank unit test (+define+AXL_MIDPOINT): no extra files
