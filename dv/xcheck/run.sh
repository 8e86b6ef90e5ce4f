#!/usr/bin/env bash
# Cross-check of the reference model's single-stage walks against QEMU
set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
repo="$(cd "$here/../.." && pwd)"
build="${BUILD_DIR:-$repo/build/xcheck}"
read -r -a seeds <<<"${XCHECK_SEEDS:-1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16}"
accesses="${XCHECK_ACCESSES:-400}"
limit="${XCHECK_TIMEOUT:-60}"

# Svade comes from svadu=off with svade=on, and the program also clears menvcfg.ADUE
qemu_cpu="rv64,svnapot=on,svpbmt=on,svadu=off,svade=on"
cross_flags=(-march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -Wall -Wextra -Werror -ffreestanding -fno-builtin -nostdlib -nostartfiles)

passed=0
failed=0

finish() {
  echo "$passed passed, $failed failed"
  if [ "$failed" -ne 0 ] || [ "${1:-0}" -ne 0 ]; then
    exit 1
  fi
  exit 0
}

# Tools
for tool in python3 gcc riscv64-unknown-elf-gcc qemu-system-riscv64 timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "run.sh: $tool not found" >&2
    failed=${#seeds[@]}
    finish 1
  fi
done

# Model driver, built once
mkdir -p "$build"
if ! gcc -O2 -Wall -Wextra -Werror -I"$repo/dv/model" -c -o "$build/model_driver.o" "$here/model_driver.c" \
  2>"$build/model_driver.log" ||
  ! gcc -O2 -I"$repo/dv/model" -o "$build/model_driver" "$build/model_driver.o" "$repo/dv/model/ist_model.c" \
    2>>"$build/model_driver.log"; then
  cat "$build/model_driver.log" >&2
  echo "run.sh: model driver does not build" >&2
  failed=${#seeds[@]}
  finish 1
fi

coverage_files=()
for seed in "${seeds[@]}"; do
  out="$build/seed_$seed"
  rm -rf "$out"
  mkdir -p "$out"
  status="FAIL"

  if ! python3 "$here/gen.py" --seed "$seed" --accesses "$accesses" --out "$out" >"$out/gen.log" 2>&1; then
    echo "seed $seed: generator failed (see $out/gen.log)"
  elif ! riscv64-unknown-elf-gcc "${cross_flags[@]}" -I"$out" -T "$here/link.ld" -o "$out/xcheck.elf" \
    "$here/start.S" "$here/xcheck.c" -lgcc >"$out/build.log" 2>&1; then
    echo "seed $seed: program does not build (see $out/build.log)"
  elif ! "$build/model_driver" "$out/model_input.txt" >"$out/model_out.txt" 2>"$out/model.log"; then
    echo "seed $seed: model driver failed (see $out/model.log)"
  elif ! timeout "$limit" qemu-system-riscv64 -machine virt -cpu "$qemu_cpu" -m 64M -bios none \
    -display none -monitor none -serial "file:$out/uart.txt" -kernel "$out/xcheck.elf" \
    -d int -D "$out/qemu.log" >"$out/qemu.out" 2>&1; then
    echo "seed $seed: QEMU failed or timed out (see $out/qemu.out)"
  elif ! python3 "$here/compare.py" --accesses "$out/accesses.txt" --model "$out/model_out.txt" \
    --log "$out/qemu.log" --uart "$out/uart.txt" --coverage "$out/coverage.txt" >"$out/compare.log" 2>&1; then
    sed "s/^/seed $seed: /" "$out/compare.log"
  else
    status="PASS"
    coverage_files+=("$out/coverage.txt")
  fi

  echo "seed $seed: $status $(tail -n 1 "$out/compare.log" 2>/dev/null)"
  if [ "$status" = "PASS" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

# Every page size and fault class must have been reached by the passing seeds
coverage_status=1
if [ ${#coverage_files[@]} -gt 0 ] && python3 "$here/compare.py" --check-coverage "${coverage_files[@]}"; then
  coverage_status=0
fi
finish "$coverage_status"
