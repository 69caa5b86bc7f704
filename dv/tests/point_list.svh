"transaction_full": test_transaction_full();
"saturated_counter": test_saturated_counter();
"commit_during_cleanup": test_commit_during_cleanup();
"ternary_delete": test_ternary_delete();
"response_backlog": test_response_backlog();
