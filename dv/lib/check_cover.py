#!/usr/bin/env python3
"""Merge the cover-point databases of every bench run under a build folder and report missed points.

Usage: python3 dv/lib/check_cover.py BUILD
"""

import sys
from pathlib import Path

import yaml

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ngp_cover  # noqa: E402


def runs_of(build):
    """Run folders of the covering benches, as BUILD/SIM/BENCH[.PART]/ with an exit file or results."""
    found = []
    for folder in sorted(build.glob("*/*")):
        if not folder.is_dir() or folder.name.split(".")[0] not in ngp_cover.BENCHES:
            continue
        if (folder / "exit").exists() or (folder / "results.xml").exists():
            found.append(folder)
    return found


def read_database(path, wanted):
    """{point: {bin: hits}} of one file, checked against the points that ngp_cover defines."""
    data = yaml.safe_load(path.read_text())
    if not isinstance(data, dict):
        raise ValueError("not a mapping of cover items")
    hits = {}
    for name, bins in wanted.items():
        item = data.get(name)
        if not isinstance(item, dict) or not isinstance(item.get("bins:_hits"), dict):
            raise ValueError(f"no bins for {name}")
        values = {str(key): value for key, value in item["bins:_hits"].items()}
        if sorted(values) != sorted(bins):
            raise ValueError(f"bins of {name} differ from the definition")
        for key, value in values.items():
            if not isinstance(value, int) or value < 0:
                raise ValueError(f"{name} bin {key}: hit count {value!r}")
        hits[name] = values
    extra = [name for name, item in data.items()
             if name not in wanted and isinstance(item, dict) and "bins:_hits" in item]
    if extra:
        raise ValueError(f"points not in the definition: {', '.join(extra)}")
    return hits


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__.strip())
    build = Path(sys.argv[1])
    wanted = ngp_cover.points()
    total = {name: dict.fromkeys(bins, 0) for name, bins in wanted.items()}
    problems = []

    runs = runs_of(build)
    if not runs:
        problems.append(f"no run of {', '.join(ngp_cover.BENCHES)} under {build}")
    for folder in runs:
        path = folder / ngp_cover.DATABASE
        sources = folder / "sources.f"
        if not path.exists():
            problems.append(f"{folder}: no {ngp_cover.DATABASE}")
            continue
        if sources.exists() and path.stat().st_mtime < sources.stat().st_mtime:
            problems.append(f"{folder}: {ngp_cover.DATABASE} is older than the run")
            continue
        try:
            hits = read_database(path, wanted)
        except (OSError, ValueError, yaml.YAMLError) as error:
            problems.append(f"{path}: cannot be read ({str(error).splitlines()[0]})")
            continue
        for name, values in hits.items():
            for key, value in values.items():
                total[name][key] += value

    missed = []
    print(f"{len(runs)} runs of {', '.join(ngp_cover.BENCHES)} under {build}")
    for name in sorted(total):
        bins = total[name]
        print(f"{name}: {sum(1 for v in bins.values() if v)} of {len(bins)} bins hit")
        for key, value in bins.items():
            print(f"    {key}: {value}")
            if not value:
                missed.append(f"{name} {key}")
    for line in missed:
        print(f"MISSED: {line}")
    for line in problems:
        print(f"FAILED: {line}")
    hit = sum(len(bins) for bins in total.values()) - len(missed)
    print(f"{hit} of {hit + len(missed)} bins hit, {len(missed)} missed, {len(problems)} run problems")
    return 1 if missed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
