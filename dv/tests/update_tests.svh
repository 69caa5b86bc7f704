`include "test_cleanup_completion.svh"
`include "test_ternary_delete.svh"
`include "test_cam_occupancy.svh"
