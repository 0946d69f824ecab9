"""Program text and command line shared by the field program generators"""

import argparse
import sys


def join(header, body):
    """Header lines as they are, then the body indented, with labels and comments at the margin"""
    text = "\n".join(header)
    for line in body:
        if line.startswith(";"):
            text += "\n" + line
        elif ":" in line.split()[0]:
            label, _, rest = line.partition(": ")
            text += f"\n{label + ':':8}{rest}"
        else:
            text += "\n        " + line
    return text + "\n"


def run(program, description, name):
    """Writes the program to -o or to standard output"""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("-o", "--output")
    args = parser.parse_args()
    text = program()
    if args.output:
        with open(args.output, "w", encoding="utf-8") as output:
            output.write(text)
        print(f"{name}: wrote {text.count(chr(10))} lines to {args.output}", file=sys.stderr)
    else:
        sys.stdout.write(text)
    return 0
