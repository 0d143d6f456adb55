(This section is written with the unit that implements it.)
