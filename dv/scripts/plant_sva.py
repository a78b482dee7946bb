#!/usr/bin/env python3
"""Plant each fault of dv/sva/plants.tsv in a scratch copy of the tree and check that its property fires."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COPIED = ["Makefile", "rtl", "dv", "tools", "syn", "formal", "sw"]


def read_plants(path):
    plants = []
    with open(path) as table:
        for number, row in enumerate(table, 1):
            row = row.rstrip("\n")
            if not row or row.startswith("#"):
                continue
            fields = row.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != 6:
                sys.exit(f"{path}:{number}: six fields expected, found {len(fields)}")
            plant_id, file, test, properties, original, planted = fields
            plants.append({"id": plant_id, "file": file, "test": test,
                           "properties": properties.split(), "original": original, "planted": planted})
    return plants


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, destination / name, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, destination / name)


def run_plant(plant, scratch, ccache, timeout):
    tree = scratch / plant["id"]
    copy_tree(tree)
    target = tree / plant["file"]
    text = target.read_text()
    count = text.count(plant["original"])
    if count != 1:
        return False, f"original text found {count} times in {plant['file']}"
    target.write_text(text.replace(plant["original"], plant["planted"]))

    build = tree / "build"
    plusargs = "+verilator+rand+reset+2 +verilator+seed+1 +verilator+error+limit+1000"
    command = ["make", "--no-print-directory", f"BUILD={build}", f"SIM_PLUSARGS={plusargs}",
               f"{build}/test/{plant['test']}/result"]
    environment = dict(os.environ, CCACHE_DIR=str(ccache))
    subprocess.run(command, cwd=tree, env=environment, stdout=subprocess.DEVNULL,
                   stderr=subprocess.DEVNULL, timeout=timeout)
    log = build / "test" / plant["test"] / "log"
    if not log.exists():
        return False, f"no log, see {build}/sim"
    fired = sorted(set(re.findall(r"Assertion failed in \S*?\.(a_\w+)", log.read_text())))
    missing = [name for name in plant["properties"] if name not in fired]
    detail = "fired " + (" ".join(fired) if fired else "nothing")
    return not missing, detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--plants", default=str(ROOT / "dv/sva/plants.tsv"))
    parser.add_argument("--scratch", required=True)
    parser.add_argument("--ccache", required=True)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    plants = read_plants(args.plants)
    if args.ids:
        plants = [plant for plant in plants if plant["id"] in args.ids]
    failed = 0
    for plant in plants:
        ok, detail = run_plant(plant, Path(args.scratch).resolve(), Path(args.ccache).resolve(), args.timeout)
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} {plant['id']} ({plant['test']}, wants {' '.join(plant['properties'])}): {detail}",
              flush=True)
    print(f"{len(plants) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
