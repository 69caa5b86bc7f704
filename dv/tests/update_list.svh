"cleanup_completion": test_cleanup_completion();
"ternary_index": test_ternary_index();
"cam_occupancy": test_cam_occupancy();
