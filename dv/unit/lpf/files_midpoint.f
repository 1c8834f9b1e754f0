// Midpoint point of the match window unit test (+define+AXL_MIDPOINT): two events a cycle
