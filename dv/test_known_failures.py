#!/usr/bin/env python3
"""Known failure rules of run_tests.py, on made-up results."""

import sys
import tempfile
import unittest
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import run_tests  # noqa: E402

SUITES = {"alpha": (), "beta": (2, 3)}
REASON = "stimulus, expected, seen"


def judged(outcomes, known, ran=None, selected=None):
    if ran is None:
        ran = {("alpha", ""), ("beta", "")}
    return run_tests.judge(outcomes, {name: REASON for name in known}, SUITES, ran,
                           selected or {})


class KnownFailureRules(unittest.TestCase):

    def assertCounts(self, result, failed, errors):
        lines, got_failed, got_errors = result
        self.assertEqual((got_failed, got_errors), (failed, errors), "\n".join(lines))

    def test_clean_run(self):
        result = judged([("alpha::one", True, ""), ("beta::two", True, "")], [])
        self.assertCounts(result, 0, 0)
        self.assertIn("PASS   alpha::one", result[0])
        self.assertIn("known failures: 0", result[0])

    def test_listed_failure_is_known(self):
        result = judged([("alpha::one", False, "assert"), ("beta::two", True, "")],
                        ["alpha::one"])
        self.assertCounts(result, 0, 0)
        self.assertIn(f"KNOWN  alpha::one  ({REASON})", result[0])
        self.assertIn("known failures: 1", result[0])

    def test_listed_failure_at_stimulus_seed_is_known(self):
        ran = {("beta", ""), ("beta", "@seed2")}
        result = judged([("beta::two", True, ""), ("beta::two@seed2", False, "assert")],
                        ["beta::two@seed2"], ran)
        self.assertCounts(result, 0, 0)
        self.assertIn(f"KNOWN  beta::two@seed2  ({REASON})", result[0])

    def test_unlisted_failure_fails(self):
        result = judged([("alpha::one", False, "assert"), ("alpha::two", False, "assert")],
                        ["alpha::two"])
        self.assertCounts(result, 1, 0)
        self.assertIn("FAIL   alpha::one  assert", result[0])

    def test_listed_failure_that_passes_is_an_error(self):
        result = judged([("alpha::one", True, "")], ["alpha::one"])
        self.assertCounts(result, 0, 1)
        self.assertIn("ERROR  listed as a known failure but passed: alpha::one", result[0])
        self.assertIn("known failures: 0", result[0])

    def test_listed_test_skipped_fails(self):
        result = judged([("alpha::one", False, "skipped")], ["alpha::one"])
        self.assertCounts(result, 1, 0)
        self.assertIn("FAIL   alpha::one  skipped", result[0])
        self.assertIn("known failures: 0", result[0])

    def test_skipped_case_in_results_file_fails(self):
        xml = ('<testsuites><testsuite name="t">'
               '<testcase name="one"><skipped/></testcase>'
               '<testcase name="two"><failure message="assert"/></testcase>'
               '<testcase name="three"/>'
               '</testsuite></testsuites>')
        with tempfile.TemporaryDirectory() as folder:
            path = Path(folder) / "results.xml"
            path.write_text(xml)
            outcomes = run_tests.parse_results("alpha", path)
        self.assertEqual(sorted(outcomes), [("alpha::one", False, "skipped"),
                                            ("alpha::three", True, ""),
                                            ("alpha::two", False, "")])
        self.assertCounts(judged(outcomes, ["alpha::one", "alpha::two"]), 1, 0)

    def test_entry_without_result_is_an_error(self):
        result = judged([("alpha::one", True, "")], ["alpha::gone"])
        self.assertCounts(result, 0, 1)
        self.assertIn("ERROR  listed as a known failure but matched no test: alpha::gone  "
                      "(no result of this name in the run)", result[0])

    def test_entry_at_seed_run_without_result_is_an_error(self):
        ran = {("beta", ""), ("beta", "@seed3")}
        result = judged([("beta::two", True, ""), ("beta::two@seed3", True, "")],
                        ["beta::gone@seed3"], ran)
        self.assertCounts(result, 0, 1)

    def test_entry_with_named_test_without_result_is_an_error(self):
        result = judged([("alpha::one", True, "")], ["alpha::two"],
                        selected={"alpha": ["one", "two"]})
        self.assertCounts(result, 0, 1)

    def test_malformed_entries_are_errors_in_every_run(self):
        entries = ["gamma::one", "alpha::", "alpha", "alpha::one@seed2", "beta::two@seed9",
                   "beta::two@2"]
        result = judged([("alpha::one", True, "")], entries, ran={("alpha", "")})
        self.assertCounts(result, 0, len(entries))
        for entry in entries:
            self.assertIn(f"ERROR  listed as a known failure but matched no test: {entry}  "
                          "(no such suite, test or seed)", result[0])

    def test_entries_outside_the_run_are_not_judged(self):
        outcomes = [("alpha::one", True, "")]
        entries = ["beta::two", "beta::two@seed2", "alpha::other"]
        self.assertCounts(judged(outcomes, entries, ran={("alpha", "")},
                                 selected={"alpha": ["one"]}), 0, 0)

    def test_build_failure_fails(self):
        result = judged([("alpha::build", False, "compile error")], ["alpha::one"],
                        selected={"alpha": ["one"]})
        self.assertCounts(result, 1, 1)

    def test_list_file(self):
        text = ("# comment\n\nalpha::one  stimulus, expected, seen\n"
                "beta::two@seed2 case two\n")
        root = run_tests.ROOT
        with tempfile.TemporaryDirectory() as folder:
            (Path(folder) / "dv").mkdir()
            (Path(folder) / "dv" / "known_failures.txt").write_text(text)
            run_tests.ROOT = Path(folder)
            try:
                known = run_tests.load_known_failures()
            finally:
                run_tests.ROOT = root
        self.assertEqual(known, {"alpha::one": "stimulus, expected, seen",
                                 "beta::two@seed2": "case two"})

    def test_names_split(self):
        self.assertEqual(run_tests.split_name("beta::two@seed2"), ("beta", "two", "@seed2"))
        self.assertEqual(run_tests.split_name("alpha::one"), ("alpha", "one", ""))


if __name__ == "__main__":
    unittest.main()
