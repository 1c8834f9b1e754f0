// Controller point of the port front end unit test (+define+AXL_CONTROLLER): no extra files
