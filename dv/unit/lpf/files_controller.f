// Controller point of the match window unit test (+define+AXL_CONTROLLER): one event a cycle
