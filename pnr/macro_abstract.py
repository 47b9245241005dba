"""Copy a macro abstract with its supply stripes held back from the signal pins."""

import argparse
import re

# ASAP7 asks 72 nm between an M4 shape of 25 nm width or more and any other M4 shape
WIDE_SPACING = 0.072

RECT = re.compile(r"^(\s*RECT\s+)([-\d.]+)(\s+)([-\d.]+)(\s+)([-\d.]+)(\s+)([-\d.]+)(\s*;.*)$")


def shorten(lines, layer, spacing):
    """Move the left end of every supply rectangle on the layer that runs within the
    spacing of a signal pin's right edge, and return the count moved."""
    pins = []
    supplies = []
    pin = None
    use = None
    current_layer = None
    for index, line in enumerate(lines):
        words = line.split()
        if not words:
            continue
        if words[0] == "PIN":
            pin, use, current_layer = words[1], None, None
        elif words[0] == "END" and pin is not None and words[1:2] == [pin]:
            pin = None
        elif pin is not None and words[0] == "USE":
            use = words[1]
        elif pin is not None and words[0] == "LAYER":
            current_layer = words[1]
        elif pin is not None and words[0] == "RECT" and current_layer == layer:
            match = RECT.match(line)
            box = [float(match.group(number)) for number in (2, 4, 6, 8)]
            if use in ("POWER", "GROUND"):
                supplies.append((index, box))
            else:
                pins.append(box)

    moved = 0
    for index, box in supplies:
        left = box[0]
        for pin_box in pins:
            overlaps = pin_box[1] < box[3] + spacing and pin_box[3] > box[1] - spacing
            if overlaps and pin_box[2] <= box[0] < pin_box[2] + spacing:
                left = max(left, pin_box[2] + spacing)
        if left != box[0]:
            match = RECT.match(lines[index])
            lines[index] = (
                f"{match.group(1)}{left:.3f}{match.group(3)}{match.group(4)}"
                f"{match.group(5)}{match.group(6)}{match.group(7)}{match.group(8)}"
                f"{match.group(9)}"
            )
            moved += 1
    return moved


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source")
    parser.add_argument("target")
    parser.add_argument("--layer", default="M4")
    parser.add_argument("--spacing", type=float, default=WIDE_SPACING)
    args = parser.parse_args()

    with open(args.source) as handle:
        lines = handle.read().split("\n")
    moved = shorten(lines, args.layer, args.spacing)
    if moved == 0:
        raise SystemExit(f"{args.source}: no supply stripe near a pin on {args.layer}")
    with open(args.target, "w") as handle:
        handle.write("\n".join(lines))
    print(f"{args.target}: {moved} supply rectangles on {args.layer} shortened")


if __name__ == "__main__":
    main()
