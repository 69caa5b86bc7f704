"transaction_full": test_transaction_full();
"counter_saturation": test_counter_saturation();
"commit_during_cleanup": test_commit_during_cleanup();
"ternary_delete": test_ternary_delete();
"response_backlog": test_response_backlog();
