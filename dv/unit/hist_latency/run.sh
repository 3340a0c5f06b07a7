#!/bin/sh
HIST_TEST=latency_target exec "$(dirname "$0")/../hist/run.sh" "$@"
