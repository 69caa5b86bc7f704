`include "test_counter_saturation.svh"
