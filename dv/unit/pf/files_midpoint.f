// Midpoint point of the prefetcher unit test (+define+AXL_MIDPOINT): no extra files
