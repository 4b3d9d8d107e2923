#!/bin/sh
set -e
echo "#pragma once"
awk '/localparam logic \[APB_(ADDR|DATA)_W-1:0\]/ {
  name = $4; value = $6; sub(/;.*/, "", value); sub(/.*'"'"'h/, "", value); gsub(/_/, "", value);
  printf "#define PKG_%s 0x%su\n", name, value }' "$1"
