// Controller point of the bandwidth regulation unit test (+define+AXL_CONTROLLER): no extra files
