Known issues
============

This is the project's single list of failing tests, missed targets, features not yet built
and waived or skipped checks: one item and one reason each. Work may land with items listed
here; an item goes when its cause is fixed.

Items of "Failing tests" name a test id in double back-quotes, followed by `` -- `` and the
reason::

    - ``<config>/<bench>/<test>`` -- reason

``<config>`` is ``edge_dsp``, ``sensor_hub`` or ``*`` (both). The test runner reads only that
section: a listed test that fails is reported as an expected failure and does not fail
``make test``; a listed test that passes is reported so that its item can be removed; any
other line in that section, apart from blank lines, comments (``..``) and indented
continuations of a reason, is an error.

Failing tests
-------------

Missed targets
--------------

Features not yet built
----------------------

Waived or skipped checks
------------------------
