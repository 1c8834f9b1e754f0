// Controller point of the bank unit test (+define+AXL_CONTROLLER): no extra files
