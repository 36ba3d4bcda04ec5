#!/usr/bin/env bash
# Compare the dumped mesh frame with the floating-point model
exec bash "$(dirname "$0")/model_vs_float.sh" "$@"
