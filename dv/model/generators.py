# ==============================================================================
# generators.py : command line and runs shared by the case generators
# ==============================================================================
"""Options, case selection, checked model runs and parallel writing shared by
the case generators."""

import argparse
import functools
import shutil
import time
import zlib
from multiprocessing import Pool
from pathlib import Path

import casefile
from slr_model import Model


# ------------------------------------------------------------------------------
# Command line
# ------------------------------------------------------------------------------
def case_parser(description, out=None, extra=()):
    """Parser with --only, --list, the extra options given as (flags, keywords)
    and --out, whose default is out."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--only", action="append", help="case name, may repeat")
    parser.add_argument("--list", action="store_true", help="list the case names")
    for flags, keywords in extra:
        parser.add_argument(*flags, **keywords)
    parser.add_argument("--out", default=out, help="output folder")
    return parser


def chosen(parser, args, names, out_required=False):
    """Case names that the run writes, --only in the order given, or None
    after --list has printed them."""
    if args.list:
        print("\n".join(names))
        return None
    if out_required and not args.out:
        parser.error("--out is required")
    selected = args.only or list(names)
    unknown = [name for name in selected if name not in names]
    if unknown:
        parser.error(f"unknown case {unknown}")
    return selected


def chosen_rows(parser, args, rows):
    """Rows of the case table (name first) that the run writes, --only in
    table order, or None after --list has printed the names."""
    names = [row[0] for row in rows]
    if args.list:
        print("\n".join(names))
        return None
    if not args.only:
        return list(rows)
    unknown = set(args.only) - set(names)
    if unknown:
        parser.error(f"unknown case {sorted(unknown)}")
    return [row for row in rows if row[0] in args.only]


def write_plans(parser, plans, header, write, out_required=False):
    """Command line of a generator of planned cases. write(args, name, plan)
    writes each chosen case, whose files name the generator by header."""
    args = parser.parse_args()
    names = chosen(parser, args, list(plans), out_required)
    if names is None:
        return 0
    casefile.HEADER = header
    for name in names:
        write(args, name, plans[name])
    return 0


# ------------------------------------------------------------------------------
# Runs and folders
# ------------------------------------------------------------------------------
def expected_run(name, case, gates, **options):
    """Model run of a finished case, which must keep the placement's gates."""
    result = Model(case, **options).run()
    if [shot.first for shot in result.shots] != gates:
        raise AssertionError(f"{name}: gates moved between the two model runs")
    return result


def rewrite_case(case, result, folder, **options):
    """Case folder written afresh. Returns its size in bytes."""
    folder = Path(folder)
    if folder.exists():
        shutil.rmtree(folder)
    casefile.write_case(case, result, folder, **options)
    return sum(path.stat().st_size for path in folder.iterdir())


# ------------------------------------------------------------------------------
# Pooled generators
# ------------------------------------------------------------------------------
def seed_of(name):
    return zlib.crc32(name.encode())


def write_job(cases, build, summary, job):
    """Case (name, out) of a pooled generator, built by build(build name,
    case name, seed) and written into out. Returns what summary(name,
    scenario, result, detail, size, seconds) makes of it."""
    name, out = job
    started = time.time()
    scn, result, detail = build(cases[name], name, seed_of(name))
    size = rewrite_case(scn.case, result, Path(out) / name)
    return summary(name, scn, result, detail, size, time.time() - started)


def pooled_main(description, cases, header, build, summary):
    """Command line of a generator whose cases, {case name: build name}, are
    written in parallel by write_job."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--only", action="append", choices=sorted(cases))
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()
    casefile.HEADER = header
    write = functools.partial(write_job, cases, build, summary)
    jobs = [(name, args.out) for name in args.only or list(cases)]
    if args.jobs > 1 and len(jobs) > 1:
        with Pool(min(args.jobs, len(jobs))) as pool:
            lines = pool.map(write, jobs)
    else:
        lines = [write(job) for job in jobs]
    for line in lines:
        print(line)
    return 0
