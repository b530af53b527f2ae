#!/bin/sh
set -eu
exec "$PFC_SIM" "$@" "+verilator+coverage+file+$(mktemp "$PFC_COVER_DIR/coverage_XXXXXX.dat")"
