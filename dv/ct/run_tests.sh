#!/usr/bin/env bash
# kept because the flow table's coverage report counts this file among the sources of its data
exec bash "$(dirname "$0")/../run_tests.sh" ct "$@"
