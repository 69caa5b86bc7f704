"cleanup_completion": test_cleanup_completion();
"ternary_delete": test_ternary_delete();
"cam_occupancy": test_cam_occupancy();
