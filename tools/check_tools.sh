#!/usr/bin/env bash
# Check that the team tools are installed
for tool in gatesyn poppy; do
  command -v "$tool" > /dev/null 2>&1 || { echo "ci: required tool $tool not found"; exit 1; }
done
echo "ci: gatesyn $(gatesyn --version 2>&1 | head -1 | awk '{print $2}'), poppy $(poppy --version 2>&1 | head -1 | awk '{print $2}')"
