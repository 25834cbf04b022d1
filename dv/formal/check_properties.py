#!/usr/bin/env python3
# Proof property check

import sqlite3
import sys


def main():
    if len(sys.argv) != 2:
        print("usage: check_properties.py SBY_WORK_DIR")
        return 1
    work = sys.argv[1]

    # Read the properties of the proved model from the run's status database
    try:
        database = sqlite3.connect(f"file:{work}/status.sqlite?mode=ro", uri=True)
        (mode,) = database.execute("select mode from task").fetchone()
        kinds = dict(database.execute("select name, kind from task_property").fetchall())
        reached = {name for (name,) in database.execute(
            "select p.name from task_property p join task_property_status s on s.task_property = p.id "
            "where p.kind = 'COVER' and s.status = 'PASS'")}
    except (sqlite3.Error, TypeError) as error:
        print(f"properties: fail: cannot read {work}/status.sqlite: {error}")
        return 1
    asserts = [name for name, kind in kinds.items() if kind == "ASSERT"]
    covers = [name for name, kind in kinds.items() if kind == "COVER"]
    print(f"properties: {mode} task with {len(asserts)} assertions and {len(covers)} covers, "
          f"{len(reached)} covers reached")

    # A proof needs an assertion, and a cover task needs every cover reached
    if mode == "cover":
        missed = sorted(set(covers) - reached)
        for name in missed:
            print(f"properties: fail: cover not reached: {name}")
        if not covers or missed:
            print("properties: fail: the cover task did not reach every cover" if covers else
                  "properties: fail: the cover task holds no cover")
            return 1
    elif not asserts:
        print("properties: fail: the model holds no assertion")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
