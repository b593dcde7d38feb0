#!/usr/bin/env python3
"""Check a search with hand-off: the acquisition nets, then the tracking of the channel it started."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import check_acq  # noqa: E402
import check_track  # noqa: E402


if __name__ == "__main__":
    acquisition = check_acq.main()
    tracking = check_track.main()
    sys.exit(1 if acquisition or tracking else 0)
