#!/usr/bin/env python3
"""Build a unit testbench in Verilator with coverage and run it.

The testbench arguments after "--" are those the unit makefiles give the simulator.
"""

import argparse
import fcntl
import hashlib
import json
import os
import re
import shlex
import subprocess
import sys
import time

SOURCE_SUFFIXES = (".v", ".sv", ".vh", ".svh")
CXX_SUFFIXES = (".c", ".cc", ".cpp")


def parse_testbench_args(words):
    bench = {
        "top": None,
        "seed": None,
        "random_start": None,
        "params": [],
        "compile_plus": [],
        "file_lists": [],
        "sources": [],
        "plusargs": [],
    }
    index = 0
    while index < len(words):
        word = words[index]

        def value():
            if index + 1 >= len(words):
                sys.exit(f"coverage run: {word} needs a value")
            return words[index + 1]

        if word == "--top":
            bench["top"] = value()
            index += 2
        elif word == "--seed":
            bench["seed"] = int(value(), 0)
            index += 2
        elif word == "--random-start":
            bench["random_start"] = int(value(), 0)
            index += 2
        elif word == "--random-module":
            # every module starts from the random state in Verilator, see the README
            index += 2
        elif word == "-G":
            bench["params"].append(value())
            index += 2
        elif word.startswith("-G"):
            bench["params"].append(word[2:])
            index += 1
        elif word in ("-F", "-f"):
            bench["file_lists"].append((word, os.path.abspath(value())))
            bench["sources"].append((word, os.path.abspath(value())))
            index += 2
        elif word.startswith("+incdir+"):
            folders = [os.path.abspath(folder) for folder in word[len("+incdir+"):].split("+") if folder]
            bench["compile_plus"].append("+incdir+" + "+".join(folders))
            index += 1
        elif word.startswith("+define+"):
            bench["compile_plus"].append(word)
            index += 1
        elif word.startswith("+"):
            bench["plusargs"].append(word)
            index += 1
        elif word.startswith("-"):
            sys.exit(f"coverage run: option {word} is not understood")
        elif word.endswith(SOURCE_SUFFIXES + CXX_SUFFIXES):
            bench["sources"].append(("", os.path.abspath(word)))
            index += 1
        else:
            sys.exit(f"coverage run: argument {word} is neither a source nor an option")
    if not bench["top"]:
        sys.exit("coverage run: no top module given")
    return bench


def verilator_command(options, bench, obj_dir):
    command = shlex.split(options.verilator) + [
        "--binary",
        "--timing",
        "--assert",
        "--coverage-line",
        "--coverage-user",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal",
        "--timescale", options.timescale,
        "-j", str(options.build_jobs),
        "--top-module", bench["top"],
        "-Mdir", obj_dir,
        "-o", "bench",
        "-MAKEFLAGS", "CXX=" + os.path.join(os.path.dirname(os.path.abspath(__file__)), "cov_cxx.sh"),
    ]
    for param in bench["params"]:
        command.append("-G" + param)
    command += bench["compile_plus"]
    for flag, path in bench["sources"]:
        command += [flag, path] if flag else [path]
    return command


def build(options, bench):
    key_text = json.dumps(
        [options.verilator, options.timescale, bench["top"], bench["params"],
         bench["compile_plus"], bench["sources"]])
    key = hashlib.sha1(key_text.encode()).hexdigest()[:12]
    obj_dir = os.path.join(options.work, "obj", f"{bench['top']}-{key}")
    os.makedirs(obj_dir, exist_ok=True)
    binary = os.path.join(obj_dir, "bench")
    log_path = os.path.join(obj_dir, "build.log")
    command = verilator_command(options, bench, obj_dir)

    # a build is shared by every run with the same sources, so runs started together wait
    # for the first one here; Verilator itself skips the work when nothing changed
    with open(os.path.join(obj_dir, "lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        record_sources(options, bench["top"], key)
        with open(log_path, "w") as log:
            log.write(" ".join(shlex.quote(word) for word in command) + "\n")
            log.flush()
            status = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT,
                                     env=dict(os.environ, COV_CXX_UNIT="1"))
    if status != 0 or not os.path.exists(binary):
        with open(log_path) as log:
            errors = [line.rstrip() for line in log if line.startswith("%Error")]
        reason = errors[0] if errors else f"Verilator exit {status}"
        record_build(options, bench["top"], key, "failed", reason, log_path)
        print(f"coverage build of {bench['top']} failed: {reason}")
        for line in errors[:10]:
            print(line)
        print(f"build log: {log_path}")
        sys.exit(2)
    record_build(options, bench["top"], key, "ok", "", log_path)
    return binary, key


def record_sources(options, top, key):
    """Note the content of every RTL file as the build reads it, so that the report can
    refuse to merge points of two versions of one file."""
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    folder = os.path.join(options.work, "builds")
    os.makedirs(folder, exist_ok=True)
    lines = []
    for base, _, names in sorted(os.walk(os.path.join(root, "rtl"))):
        for name in sorted(names):
            if name.endswith((".v", ".vh")):
                path = os.path.join(base, name)
                with open(path, "rb") as source:
                    digest = hashlib.sha1(source.read()).hexdigest()
                lines.append(f"{digest}  {os.path.relpath(path, root)}\n")
    with open(os.path.join(folder, f"{top}-{key}.rtl"), "w") as record:
        record.writelines(lines)


def record_build(options, top, key, status, reason, log_path):
    folder = os.path.join(options.work, "builds")
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, f"{top}-{key}.tsv"), "w") as record:
        record.write("\t".join([options.label, top, status, reason, log_path]) + "\n")


def record_run(options, fields):
    path = os.path.join(options.work, "runs.tsv")
    with open(path, "a") as table:
        fcntl.flock(table, fcntl.LOCK_EX)
        table.write("\t".join(str(field) for field in fields) + "\n")


def run(options, bench, binary, key):
    os.makedirs(options.data, exist_ok=True)
    stamp = f"{os.getpid()}-{time.time_ns()}"
    data_file = os.path.join(options.data, f"{options.label}-{bench['top']}-{stamp}.dat")
    command = [binary] + bench["plusargs"] + [
        "+verilator+coverage+file+" + data_file,
        "+verilator+error+limit+1000000",
    ]
    # Verilator has one seed for $urandom and the random start state, so a random-start run
    # takes the seed of its random state
    seed = bench["random_start"] if bench["random_start"] is not None else bench["seed"]
    if seed is not None:
        command.append(f"+verilator+seed+{seed}")
    if bench["random_start"] is not None:
        command.append("+verilator+rand+reset+2")

    errors = 0
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, errors="replace")
    deadline = time.monotonic() + options.timeout
    timed_out = False
    for line in process.stdout:
        sys.stdout.write(line)
        if re.search(r"%(Error|Fatal)", line):
            errors += 1
        if time.monotonic() > deadline:
            timed_out = True
            process.kill()
            break
    process.wait()
    sys.stdout.flush()

    if timed_out:
        verdict = "time-out"
    elif process.returncode != 0:
        verdict = f"exit {process.returncode}"
    elif errors:
        verdict = f"{errors} error lines"
    else:
        verdict = "ok"
    if not os.path.exists(data_file):
        verdict += ", no coverage file"
    record_run(options, [options.label, bench["top"], key, seed, verdict, data_file,
                         " ".join(bench["plusargs"])])
    if verdict != "ok":
        print(f"coverage run of {bench['top']}: {verdict}")
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--work", required=True, help="folder for builds and the run table")
    parser.add_argument("--data", required=True, help="folder for coverage files")
    parser.add_argument("--label", default=os.environ.get("COV_LABEL", "unlabelled"))
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--timescale", default="1ns/1ps")
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=7200.0, help="seconds per run")
    if "--" not in sys.argv:
        sys.exit("coverage run: testbench arguments must follow --")
    split = sys.argv.index("--")
    options = parser.parse_args(sys.argv[1:split])
    options.work = os.path.abspath(options.work)
    options.data = os.path.abspath(options.data)

    bench = parse_testbench_args(sys.argv[split + 1:])
    binary, key = build(options, bench)
    sys.exit(run(options, bench, binary, key))


if __name__ == "__main__":
    main()
