"cleanup_completion": test_cleanup_completion();
"ternary_index": test_ternary_index();
"cam_occupancy": test_cam_occupancy();
"state_backlog": test_state_backlog();
"soak": test_soak();
