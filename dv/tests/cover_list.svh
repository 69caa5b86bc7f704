"counter_saturation": test_counter_saturation();
"cam_delete": test_cam_delete();
"relocation_right": test_relocation_right();
"bloom_collision": test_bloom_collision();
