`include "test_counter_saturation.svh"
`include "test_cam_delete.svh"
`include "test_relocation_right.svh"
`include "test_bloom_collision.svh"
