"counter_saturation": test_counter_saturation();
