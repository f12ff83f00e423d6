// Lint waivers for the whole build, one reason each

// Every build lists all library modules and macro tiles, used or not.
-Wno-unused-def
