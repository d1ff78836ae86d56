#!/usr/bin/env python3
import argparse
import bisect
import pathlib
import re
import sys


def parse_vcd(path):
    """Variables as {scope: {name: (width, code)}} and value changes as {code: ([times], [values])}."""
    scopes = {}
    changes = {}
    scope = []
    time = 0
    with open(path) as vcd:
        tokens = iter(vcd.read().split())
    for token in tokens:
        if token == "$scope":
            next(tokens)
            scope.append(next(tokens))
            while next(tokens) != "$end":
                pass
        elif token == "$upscope":
            scope.pop()
            while next(tokens) != "$end":
                pass
        elif token == "$var":
            words = []
            word = next(tokens)
            while word != "$end":
                words.append(word)
                word = next(tokens)
            name = "".join(words[3:])
            scopes.setdefault(".".join(scope), {})[name] = (int(words[1]), words[2])
            changes.setdefault(words[2], ([], []))
        elif token in ("$enddefinitions", "$comment", "$version", "$timescale", "$date"):
            while next(tokens) != "$end":
                pass
        elif token in ("$dumpvars", "$dumpall", "$dumpon", "$dumpoff", "$end"):
            continue
        elif token.startswith("#"):
            time = int(token[1:])
        elif token[0] in "bB":
            code = next(tokens)
            changes[code][0].append(time)
            changes[code][1].append(token[1:].lower())
        elif token[0] in "01xXzZ":
            code = token[1:]
            changes[code][0].append(time)
            changes[code][1].append(token[0].lower())
        else:
            raise SystemExit(f"{path}: cannot read '{token}'")
    return scopes, changes, time


def value_at(change, time, width):
    """Bits of one variable at a time, most significant first."""
    index = bisect.bisect_right(change[0], time) - 1
    value = change[1][index] if index >= 0 else "x"
    pad = value[0] if value[0] in "xz" else "0"
    return value.rjust(width, pad)[-width:]


def to_hex(bits):
    bits = bits.rjust((len(bits) + 3) // 4 * 4, "0")
    digits = []
    for start in range(0, len(bits), 4):
        nibble = bits[start:start + 4]
        digits.append("x" if any(bit in "xz" for bit in nibble) else f"{int(nibble, 2):x}")
    return "".join(digits)


def main():
    parser = argparse.ArgumentParser(
        description="Write the inputs of one scope of a VCD as one hex file per port, one line per clock cycle")
    parser.add_argument("vcd")
    parser.add_argument("outdir")
    parser.add_argument("--scope", help="scope of the design (default: the first)")
    parser.add_argument("--clock", default="clk_i")
    args = parser.parse_args()

    scopes, changes, end = parse_vcd(args.vcd)
    scope = args.scope or next(iter(scopes))
    variables = scopes[scope]
    if args.clock not in variables:
        raise SystemExit(f"{args.vcd}: no {args.clock} in scope {scope}")

    # Ports written bit by bit (name[3]) are put together again.
    ports = {}
    for name, (width, code) in variables.items():
        if name.startswith(("$", "_")):
            continue
        match = re.fullmatch(r"(\w+)\[(\d+)\]", name)
        if match:
            if width != 1:
                raise SystemExit(f"{args.vcd}: {name} is a slice of {width} bits")
            ports.setdefault(match.group(1), {})[int(match.group(2))] = code
        else:
            ports[name] = {None: (width, code)}

    # A cycle takes the values held just before its rising edge. The values at
    # the end of the trace, after the last edge, make one more cycle, so that
    # the outputs of the last frame are compared too.
    times, values = changes[variables[args.clock][1]]
    edges = [time for index, time in enumerate(times)
             if values[index] == "1" and (index == 0 or values[index - 1] != "1") and time > 0]
    samples = [time - 1 for time in edges]
    if not edges:
        raise SystemExit(f"{args.vcd}: {args.clock} never rises")
    if end > edges[-1]:
        samples.append(end)

    outdir = pathlib.Path(args.outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    for port, bits in ports.items():
        lines = []
        for time in samples:
            if None in bits:
                width, code = bits[None]
                lines.append(to_hex(value_at(changes[code], time, width)))
            else:
                high = max(bits)
                word = "".join(value_at(changes[bits[index]], time, 1) if index in bits else "x"
                               for index in range(high, -1, -1))
                lines.append(to_hex(word))
        (outdir / f"{port}.hex").write_text("\n".join(lines) + "\n")
    (outdir / "cycles").write_text(f"{len(samples)}\n")
    print(f"{len(samples)} cycles of {len(ports)} ports of scope {scope} written to {outdir}")


if __name__ == "__main__":
    sys.exit(main())
