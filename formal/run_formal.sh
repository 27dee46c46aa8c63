#!/usr/bin/env bash
# ==============================================================================
# run_formal.sh : run every proof job and summarize
# ==============================================================================

set -uo pipefail

formal_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${FORMAL_BUILD:-${formal_dir}/../build/formal}
mkdir -p "${build_dir}" && build_dir=$(cd "${build_dir}" && pwd)
jobs=${JOBS:-2}
job_timeout=${FORMAL_TIMEOUT:-900}

# ------------------------------------------------------------------------------
# Tools
# ------------------------------------------------------------------------------
# A missing tool fails the run rather than skipping jobs.
missing=0
for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla timeout; do
  if ! command -v "${tool}" > /dev/null; then
    echo "error: ${tool} is not installed" >&2
    missing=1
  fi
done
if ((missing)); then
  echo "0 passed, 1 failed"
  exit 1
fi

# ------------------------------------------------------------------------------
# Job options
# ------------------------------------------------------------------------------
# Prints the value of key in section of an .sby file
sby_option() {
  local file=$1 section=$2 key=$3
  awk -v section="[${section}]" -v key="${key}" '
    /^\[/ { inside = ($0 == section); next }
    inside && $1 == key { print $2; exit }
  ' "${file}"
}

sby_engine() {
  awk '/^\[/ { inside = ($0 == "[engines]"); next }
       inside && NF > 0 { print $1 " " $2; exit }' "$1"
}

sby_tasks() {
  awk '/^\[/ { inside = ($0 == "[tasks]"); next }
       inside && NF > 0 && $1 !~ /^#/ { print $1 }' "$1"
}

# ------------------------------------------------------------------------------
# Jobs
# ------------------------------------------------------------------------------
cd "${formal_dir}" || exit 1

shopt -s nullglob
job_files=(*.sby)
if ((${#job_files[@]} == 0)); then
  echo "error: no .sby jobs in ${formal_dir}" >&2
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0

for job_file in "${job_files[@]}"; do
  job=${job_file%.sby}
  mode=$(sby_option "${job_file}" options mode)
  depth=$(sby_option "${job_file}" options depth)
  engine=$(sby_engine "${job_file}")
  mapfile -t tasks < <(sby_tasks "${job_file}")
  log=${build_dir}/${job}.log

  start=${SECONDS}
  rm -rf "${build_dir:?}/${job}" "${build_dir:?}/${job}_"*
  if ((${#tasks[@]} > 0)); then
    timeout "${job_timeout}" sby -f -j "${jobs}" --prefix "${build_dir}/${job}" "${job_file}" \
      > "${log}" 2>&1
    status=$?
    workdirs=()
    for task in "${tasks[@]}"; do
      workdirs+=("${build_dir}/${job}_${task}")
    done
  else
    timeout "${job_timeout}" sby -f -j "${jobs}" -d "${build_dir}/${job}" "${job_file}" \
      > "${log}" 2>&1
    status=$?
    workdirs=("${build_dir}/${job}")
  fi
  elapsed=$((SECONDS - start))

  # Every workdir must report PASS; a time-out or an undecided proof fails
  verdict=PASS
  outcomes=()
  if ((status != 0)); then
    verdict=FAIL
  fi
  for workdir in "${workdirs[@]}"; do
    outcome=MISSING
    if [[ -f ${workdir}/status ]]; then
      outcome=$(awk 'NR == 1 { print $1 }' "${workdir}/status")
    fi
    if [[ ${outcome} != PASS ]]; then
      verdict=FAIL
      outcomes+=("${workdir##*/} ${outcome}")
    fi
  done

  case ${mode} in
    prove)
      if [[ ${engine} == smtbmc* ]]; then
        kind="full proof, k-induction depth ${depth} (${engine})"
      else
        kind="full proof (${engine})"
      fi
      ;;
    bmc) kind="bounded, depth ${depth} (${engine})" ;;
    *)
      kind="mode ${mode:-unknown}"
      verdict=FAIL
      ;;
  esac
  if ((${#tasks[@]} > 0)); then
    kind="${kind}, ${#tasks[@]} tasks"
  fi
  if [[ ${verdict} == FAIL ]]; then
    kind="${kind} not obtained"
    if ((${#outcomes[@]} > 0)); then
      kind="${kind}: $(IFS=,; echo "${outcomes[*]}")"
    fi
  fi
  if ((status == 124)); then
    kind="${kind}, timed out after ${job_timeout} s"
  fi

  if [[ ${verdict} == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%-4s  %-12s  %s, %d s\n' "${verdict}" "${job}" "${kind}" "${elapsed}"
done

echo "${passed} passed, ${failed} failed"
((failed == 0))
