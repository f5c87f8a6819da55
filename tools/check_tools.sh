#!/usr/bin/env bash
set -euo pipefail

# Commands that make lint, test and elab run, beside the open tools
for tool in poppy gatesyn; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "tools: '$tool' is not on PATH" >&2
    exit 1
  fi
done
