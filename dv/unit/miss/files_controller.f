// Controller point of the miss path unit test (+define+AXL_CONTROLLER): no extra files
