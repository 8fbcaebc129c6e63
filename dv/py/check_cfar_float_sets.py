#!/usr/bin/env python3
import sys

import check_cfar_float

SEPARATOR = "--next"


def main():
    """check_cfar_float.py on several sets of its arguments, separated by
    --next, in one interpreter. Loading SciPy takes longer than checking a
    small frame, so a case with one frame per setting passes all of them at
    once."""
    sets, current = [], []
    for word in sys.argv[1:]:
        if word == SEPARATOR:
            sets.append(current)
            current = []
        else:
            current.append(word)
    sets.append(current)
    sets = [words for words in sets if words]
    if not sets:
        print("FAIL no set of arguments given")
        print("check_cfar_float_sets: 0 sets, 0 passed, 1 failed")
        return 1

    failed = 0
    for number, words in enumerate(sets):
        print(f"check_cfar_float_sets: set {number}", flush=True)
        sys.argv = ["check_cfar_float.py", *words]
        try:
            status = check_cfar_float.main()
        except SystemExit as error:
            status = error.code if isinstance(error.code, int) else 1
        except Exception as error:  # a set that raises fails, and the next one still runs
            print(f"FAIL set {number}: {type(error).__name__}: {error}")
            status = 1
        failed += status != 0
        sys.stdout.flush()
    print(f"check_cfar_float_sets: {len(sets)} sets, {len(sets) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
