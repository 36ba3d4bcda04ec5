#!/usr/bin/env bash
# Compare dumped frames of the mesh scenes with the floating-point model
exec bash "$(dirname "$0")/model_vs_float.sh" "$@"
