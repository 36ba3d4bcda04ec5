#!/usr/bin/env bash
# Check the light target 1 run as the full one
exec bash "$(dirname "$0")/top_target1.sh" "$@"
