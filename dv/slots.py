#!/usr/bin/env python3
# Shared job slots

import fcntl
import os
import random
import subprocess
import sys
import time


def enabled():
    return bool(os.environ.get("AL_SLOTS"))


# Hold the lock on one of AL_SLOT_COUNT files in the AL_SLOTS folder. The kernel
# drops the lock when its holder exits, so a crash or a kill never loses a slot.
def acquire(poll=1.0):
    folder = os.environ.get("AL_SLOTS")
    if not folder:
        return None
    count = max(1, int(os.environ.get("AL_SLOT_COUNT", "1")))
    os.makedirs(folder, exist_ok=True)

    # Try every slot, then wait a little; a short poll puts a job ahead of the others
    while True:
        for index in random.sample(range(count), count):
            handle = open(os.path.join(folder, f"slot{index}"), "a")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                return handle
            except BlockingIOError:
                handle.close()
        time.sleep(poll * random.uniform(0.5, 1.5))


# Whatever runs inside a slot takes no further slot
def child_env(env=None):
    env = dict(os.environ if env is None else env)
    env.pop("AL_SLOTS", None)
    return env


def run(command, poll=1.0, **kwargs):
    handle = acquire(poll)
    try:
        if handle is not None:
            kwargs["env"] = child_env(kwargs.get("env"))
        return subprocess.run(command, **kwargs)
    finally:
        if handle is not None:
            handle.close()


def main():
    args = sys.argv[1:]
    poll = 1.0
    if len(args) >= 2 and args[0] == "--poll":
        poll = float(args[1])
        args = args[2:]
    if args and args[0] == "--":
        args = args[1:]
    if not args:
        print("usage: slots.py [--poll SECONDS] [--] COMMAND [ARGS]", file=sys.stderr)
        return 2
    return run(args, poll=poll, stdin=subprocess.DEVNULL).returncode


if __name__ == "__main__":
    sys.exit(main())
