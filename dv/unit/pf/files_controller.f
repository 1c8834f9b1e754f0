// Controller point of the prefetcher unit test (+define+AXL_CONTROLLER): no extra files
