#!/usr/bin/env python3

import re
import sys

COUNT = re.compile(r"\((T0|T1|TZ|TX|TB|TC) (\d+)\)")


# The two files come from one build and one seed, stopped at the start and at
# the end of the window, so they list the same nets in the same order and
# each count of the window is the difference of two lines.
def main():
    if len(sys.argv) != 4:
        sys.exit("usage: saif_window.py START.saif END.saif WINDOW.saif")
    start_path, end_path, window_path = sys.argv[1:]
    nets = 0
    with open(start_path) as start, open(end_path) as end, open(window_path, "w") as window:
        for line_number, (first, last) in enumerate(zip(start, end), 1):
            if first.startswith("(DURATION"):
                duration = int(last.split()[1].rstrip(")")) - int(first.split()[1].rstrip(")"))
                if duration <= 0:
                    sys.exit("the window is empty")
                window.write("(DURATION %d)\n" % duration)
                continue
            first_counts = COUNT.findall(first)
            if not first_counts:
                if first != last:
                    sys.exit("line %d differs outside the counts" % line_number)
                window.write(last)
                continue
            if COUNT.sub("", first) != COUNT.sub("", last):
                sys.exit("line %d names a different net" % line_number)
            counts = dict(COUNT.findall(last))
            for name, value in first_counts:
                counts[name] = int(counts[name]) - int(value)
                if counts[name] < 0:
                    sys.exit("line %d counts backwards" % line_number)
            window.write(COUNT.sub(lambda match: "(%s %d)" % (match.group(1), counts[match.group(1)]), last))
            nets += 1
        if start.readline() or end.readline():
            sys.exit("the two files list different nets")
    print("%d nets in the window" % nets)


if __name__ == "__main__":
    main()
