"""Command line of the table generators: write the table, or check the committed one."""

import argparse
import pathlib
import sys


def main(description, script, output, render):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--output", type=pathlib.Path, default=output)
    parser.add_argument("--check", action="store_true",
                        help="fail unless the output file equals the generated text")
    args = parser.parse_args()
    text = render()
    if args.check:
        if not args.output.is_file() or args.output.read_text() != text:
            print(f"{args.output}: not current, run {script}", file=sys.stderr)
            return 1
        print(f"{args.output}: current")
        return 0
    args.output.write_text(text)
    return 0
