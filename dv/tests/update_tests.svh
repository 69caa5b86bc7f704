`include "test_cleanup_completion.svh"
`include "test_ternary_index.svh"
`include "test_cam_occupancy.svh"
